# Pamplona-VLC

Pamplona-VLC is a receive baseband for visible-light OFDM. It takes one
12-bit photodiode ADC sample per clock at 533.33 MHz, finds frames, tracks the
sampling-clock offset, equalizes up to 511 subcarriers and hands signed 8-bit
LLRs to an LDPC decoder over AXI4-Stream, with a per-frame report on a second
stream. It is written in Verilog-2005 for ASAP7.

This is release 1.0. Software reads the release from the `VERSION` register
(0x018, major 1 and minor 0, `0x00000100`), the build from `BUILD` (0x004)
and the block's identifier from `ID` (0x000); `sw/pvl_regs.h` gives the map.

```
 ADC -> afe_front -+-> sample_buffer -> led_lut -> resampler -> dc_bias -> fft -> chest -> equalizer -> demapper -> llr_out -> LLR stream
                   |                                  ^                            |    ^                  |
                   +-> detect ------> seq ------------+----------------------------+--> sco, eq_track     +--> stats_report -> report stream
 TIA gain <- afe_front (AGC)          regs (APB) configures every unit
```

The top level `pvl_top` holds the register file and three wiring blocks:
the acquisition front (`pvl_acquisition`: AFE front, sample buffer, LED LUT,
detection, sequencer, gap hold), the symbol path (`pvl_symbol_path`:
resampler, SCO loop, DC bias, FFT, channel estimator, pilot tracking,
equalizer) and the outputs (`pvl_outputs`: demapper, LLR output, statistics
and report). `doc/architecture.rst` describes the units.

Read the RTL with `-F rtl/pvl.f`, whose paths and include folder are
relative to the list itself. Every array over 4,096 bits sits on one of six
memory macros of the ASAP7 platform of OpenROAD-flow-scripts
(`fakeram7_256x32` and the others that `dv/ram_models.f` names). Simulation
takes their models from `dv/ram_models.f`, and synthesis their Liberty
views. `doc/interface.rst` gives the ports, an example instance and the
register map.

## Builds

One source tree gives two builds, chosen by the parameter `ACO_BUILD` of
`pvl_top`:

| `ACO_BUILD` | Build | Subcarriers |
|---|---|---|
| 0 | DCO-OFDM, with a DC bias | 511 |
| 1 | ACO-OFDM, odd subcarriers only, clipped at zero | 256 |

Ports, registers and `L_FIX` are the same in both. `BUILD[0]` reads the
parameter back. `make lint`, `make elab` and `make synth` run both builds,
and each test of `dv/tests.list` names its build. The targets of one unit
(`synth-unit`, `pnr-unit`, `equiv`, `netlist-sim`) take the DCO build unless
you add `UNIT_PARAM=ACO_BUILD=1`, and `make top-netlist-sim` takes `BUILD=0`
or `BUILD=1`.

`L_FIX`, the latency from the last raw sample of a data symbol to its last
LLR beat, is 4096 clocks for every loading, build and setting of the
sampling-clock loop, and `BUILD[31:16]` reads it.

## Features

Every feature below is in the RTL of both builds and is checked by the tests
named in `doc/verification.rst`.

- ADC offset removal, saturation counts, TIA gain compensation switched exactly
  `GAIN_DELAY` samples after the gain strobe, AGC that measures each frame
  and steps the gain in the guard after it, clear of the next frame's
  preamble, guard background and per-symbol background tracking, fine gain.
- Two-bank piecewise-linear LED post-distortion LUT loaded over APB, with
  bypass as the reset default, and window reads and writes that wait while
  the datapath reads the addressed bank.
- Delayed-autocorrelation trigger with hysteresis, training cross-correlation,
  first-pair acceptance, timebase capture of the integer frame boundary.
- Resampler with CP removal, slips and inserts inside the CP, and an 8-tap
  cubic Farrow interpolator for the drift inside a body. SCO loop on the pilot
  timing error.
- Exact per-body mean and variance, 1,024-point real FFT (512-point radix-2^2
  SDF pipeline and split stage, pilot pass first, four bins in every five
  clocks).
- Least-squares channel estimate with the second pass that aligns the two
  training symbols, edge-aware smoothing, noise estimate, pilot common gain
  and slope, fine offset in 1/64 sample from a joint fit of delay and rate
  over the training symbols, the header and the loop's end-of-frame rate,
  with link phase calibration, and the fit's rate in the report. The
  training drift leakage is subtracted with a kernel that takes the
  neighbours above k = 511 from the mirror image at their signed frequency.
- Equalizer with the effective SNR per subcarrier as a 16-bit float (-18 to
  72 dB). With `MMSE_EN` the clip unit adds the Bussgang clip ratio of each
  data symbol and its clipping noise, from the clip levels, the bias and the
  window variance, and the SNR takes the channel-estimation error, the
  Farrow interpolation error at the loop's rate and the drift leakage that
  the training and header bodies leave at that rate.
- Pilot tracking across the data symbols of a frame: the raw pilot gains are
  averaged with a weight that falls to a floor set by `TRACK_DEPTH`, and the
  residual timing is fitted as a line of offset and rate that takes the
  loop's phase steps as known inputs. The header keeps its raw values, the
  SCO loop still takes the raw slope, and the effective SNR carries the
  tracked estimate's error.
- Max-log LLRs for 1 to 10 bits per subcarrier, modulation codes and four
  loading tables in two banks.
- LLR stream with header beat, symbol markers, a 640-beat buffer, the last beat
  of every symbol released at a fixed latency, and a clean drop on overflow,
  with every owed abort beat written ahead of any later beat. What a drop
  does to the rest of the frame, its report and the next frame is specified
  to the clock and followed by the model.
- Header descrambling, soft combining and CRC, a header deadline at B + 9216
  that ends a frame whose header never comes, frame records for two frames in
  flight with a count of dropped candidates, back-to-back frames, report
  stream with per-subcarrier SNR and EVM.
- APB4 register file with shadow registers, the TIA gain table and the link
  calibration table committed at a gap sample and carried as an epoch tag, so
  no configuration swap lands inside a frame. With the loop running, the gap
  opens only once the frame's last sample has passed, drift included.
- Delay lines in SRAM that restart cleanly at a soft reset.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers, frame format, streams, reset and commit rules |
| `doc/datapath.rst` | the arithmetic of every unit, to the bit |
| `doc/architecture.rst` | the design as built |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/verification.rst` | the test plan and what each test checks |
| `sw/pvl_regs.h` | register header for software |
| `tools/README.rst` | which tool runs each step, and their versions |
| `dv/mutants/README.rst` | the mutant table and how each row is judged |
| `dv/known_issues.list` | every known issue, one line and a reason each |

## Checks

Run the checks that continuous integration runs with:

```
make ci
```

The checks need the tools that `tools/README.rst` lists, Python 3 with NumPy
and SciPy, and gcc, which builds the reference model.

`make ci` runs `tools-check` (Verilator, slang, Yosys, eqy, the simulator and
synthesis are installed; the proof runner checks its own tools), `lint`
(Verilator `-Wall` and slang on both builds, and the add-chain audit, which
fails on any carry chain or product over 24 bits in one stage in any RTL
file, in a flat elaboration of each build, and on any such product also in
an elaboration that keeps the hierarchy), `test` (the reference model's
cross-checks against NumPy and SciPy, then the unit and top-level tests in
the simulator, directed and random on fixed seeds, every LLR and report
beat against the reference model), `elab`
(synthesis reads each build and refuses latches, combinational loops,
undriven and multiply driven nets), `coverage` (line, branch and cover-point
coverage in Verilator of the tests of `dv/coverage/ci_tests.list` and
`dv/coverage/ci_extra.list`, both builds merged, failing below 90% of the
line or branch points of `rtl/` or on any cover point that no test hits),
`formal` (22 SymbiYosys proofs of the ordering, ownership, epoch and bound
properties under `formal/`) and `mutants` (deliberate one-line faults
applied to copies of the RTL, each run against its unit's tests, and a row
that no test can kill proved equivalent with eqy or an induction in Yosys).
A test or proof that fails and is named in `dv/known_issues.list` is
reported as `KNOWN` and does not fail the run only when it ended on its own
and every error line of its log (every failed assertion of a proof) matches
a pattern of its list line, which holds the listed failure's message and
figure. Any other error, a `$fatal`, a time-out or a crash fails it, and an
undecided proof is never counted as a pass.

The coverage list of `make ci` was chosen by `dv/coverage/choose_tests.py`
from a whole pass of every test, to reach what that pass reaches at a small
part of its CPU time. `make coverage-full` runs every test in Verilator
instead. It takes over an hour on an 8-core machine, most of it in the long
statistical top-level tests, so it runs outside `make ci`
(`weakness:coverage-run-time`).

`.ci/run` in a clean clone with an empty `HOME` (commit 530dba8) passed
`make ci` in 48 minutes on an 8-core machine, longer than the half hour
aimed at: 345 model checks, 259 tests (247 passed, 12 failed as listed),
16 minutes for coverage, 2 for the proofs and the 107 mutant rows in the
rest. The top-level tests in the simulator take most of it. The commits
after it change documents, add one weakness line to the known-issues list
and give two model exports one shared lookup, after which the model checks
and six equalizer tests were run.

The tool commands sit in `tools/`. These run outside continuous
integration:

| Target | What it does |
|---|---|
| `make synth` | synthesizes both builds and reports the slack per unit |
| `make synth-unit UNIT=name` | synthesizes one unit alone |
| `make port-splits` | budgets the unit ports that have logic on both sides, from the netlists of `make synth` |
| `make pnr-export`, then `make pnr` in `build/tree_COMMIT` | lays out every unit in both builds |
| `make pnr-unit UNIT=name` | lays out one unit (`UNIT_PARAM=ACO_BUILD=1` for the ACO build) |
| `make equiv UNIT=name [ROUTED=1]` | proves a unit's synthesis or routed netlist equal to its RTL |
| `make equiv-pnr` | proves every routed netlist |
| `make netlist-sim UNIT=name TEST=test` | runs a unit test on the unit's gate netlist |
| `make top-netlist-sim TEST=name BUILD=n` | runs a top-level test on the synthesized `pvl_top` |
| `make coverage-full` | line, branch and cover-point coverage in Verilator of every test |
| `make project-preamble` | the model's projection of the frame-start share with the short preamble in the fit |

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' own figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| `L_FIX`, last raw sample of a data symbol to its last LLR beat | fixed, the same for every loading, build and SCO | 4096 clocks for MOD 0 to 10 in both builds and with SCO on | `make test` (`top_lfix`, `top_lfix_aco`, `top_lfix_sco`) |
| Residual timing error at +/-100 ppm over 2,000 symbols | under 1/32 sample RMS | 0.0090 and 0.0093 sample RMS, 0.0088 to 0.0095 with flicker or an ambient step | `make test` (`top_sco_sweep_*`) |
| Frame-start timestamp at 15 dB, 504 frames over six channels, half of them one-symbol frames, with `SCO_EN` set on every channel | within 1/64 sample in 99% of 500 frames | missed: 376 of 504 (74.6%) in the DCO build and 341 of 504 (67.7%) in the ACO build; per channel of 84 frames 82.1% (flat), 66.7% (fs/8 LED), 76.2% (fs/4 LED), 71.4% (flicker), 71.4% (+100 ppm) and 79.8% (-100 ppm) in the DCO build, and 69.0%, 66.7%, 69.0%, 67.9%, 66.7% and 66.7% in the ACO build | `make test` (`top_time_target`, `top_time_target_aco`) |
| Frame-start share with the short preamble as a fourth symbol of the fit, in the model only | the same | projected 93.3% (DCO) and 88.2% (ACO) of 3,024 stamps with `SCO_EN` set on every channel, against 76.8% and 67.1% for the three-symbol fit that the RTL builds, run by the model on the same frames | `make project-preamble` |
| Equalized EVM against the clipping-aware double-precision model at 30 dB | within 0.5 dB with clipping at both rails | met on every frame at the equalizer output (worst 0.20 dB at drive sigma 0.17 and 0.20, 0.11 dB at 0.25, 0.10 and 0.40 dB in the ACO runs at 0.40 and 0.45, 0.24 and 0.26 dB where the data clip harder than the training) and in every report of `top_evm_clip` (0.07 to 0.31 dB above the model) | `make test` (`top_eq_evm_clip_*`, `top_eq_dr14`, `top_eq_dr14_aco`, `top_evm_clip`) |
| LLRs, equalized points and report beats against the reference model's fixed-point path | bit-exact | every LLR and report beat of the frame tests and every equalized point and `eq_snr` word of the equalizer tests, with the sampling-clock offset on and off, zero-forcing and MMSE, pilot tracking on and off, modulation codes 1 to 10 and loading tables; in the random regression every LLR and compared report field of all 871 frames (496 with SCO off, 375 with SCO on, 109 ended by an LLR drop); the statistics beats of a dropped frame are not compared | `make test` (`top_clean_mod2`, `top_mod_sweep`, `top_sco_sweep_*`, `top_eq_*`, `top_track_*`, `top_random_*`) |
| Bit errors of 1024-QAM at +100 ppm and 45 dB | within the model's limit (3.1e-2, with the Farrow error) | 6.0e-3 to 6.5e-3 | `make test` (`top_sco_qam1024`) |
| Missed frames at 15 dB with the reset `XCORR_THRESH` | none stated; for the reset value | 0 of 200 in both builds on the flat channel and at +/-100 ppm | `make test` (`top_detect_rate_*`) |
| Header peak-to-average ratio, median of 100 frames | close to that of data | 10.0 dB against 10.5 dB for QPSK data (DCO), 9.7 against 10.0 dB (ACO); 21.1 and 17.4 dB before scrambling | `make test` (`dv/model/check_tx.py`) |
| Formal proofs | every proof decided and passing | 22 of 22 pass, the slowest in 121 s, 121 s for all on 8 jobs | `make formal` |
| Mutants | every row killed or proved, at most two waived | 107 rows, 55 of them in control logic: 99 killed, 7 proved equivalent, 1 waived | `make mutants` |
| Line and branch coverage of `rtl/`, both builds | 90% each, every cover point hit | met: 97.9% of lines (1,743 of 1,781 points) and 98.9% of branches (1,955 of 1,976), 76 of 76 cover-point bins, from the 38 tests of the coverage lists; a whole pass of every test on earlier RTL reached 97.9% and 98.9% | `make coverage` (`make coverage-full` for the whole pass) |
| Synthesis, DCO build | 533.33 MHz | 454,754 cells, 87,745 um2, 74 macros, +70 ps by the layout estimate at the slow corner | `make synth` |
| Synthesis, ACO build | 533.33 MHz | 451,177 cells, 87,516 um2, 74 macros, +23 ps by the layout estimate | `make synth` |

In both builds, SNR is the variance of the noise-free received light
(ambient light excluded) over the data bodies of all frames in the stimulus
stream, divided by the variance of the Gaussian noise that the reference
model adds at the mean received level.

The synthesis figures were measured on the RTL and constraints of commit
181d14b.

## Unit layouts

The design has about 450,000 cells, so each unit is synthesized alone with
`syn/pvl_top.sdc` and placed and routed on ASAP7 at 533.33 MHz (1.875 ns).
Every layout takes `syn/config.mk` and `syn/pvl_unit.sdc` with the same
settings, hold included (`HOLD_SLACK_MARGIN` of 20 ps), except that the
register file is placed at 25% core utilization instead of 40%, because its
configuration buses need more pins than its cells need area. Lay out every
unit with `make pnr-export` and then `make pnr` in the exported tree
`build/tree_COMMIT`, which holds the committed RTL while you edit. It lays
out the 17 units in the DCO build and then the eight units that take
`ACO_BUILD` in the ACO build, two at a time.
Lay out one unit with `make pnr-unit UNIT=name` (add
`UNIT_PARAM=ACO_BUILD=1` for the ACO build). The steps and the reports are
described in `tools/README.rst`.

The block's constraints (`syn/pvl_top.sdc`) and those of a unit layout
(`syn/pvl_unit.sdc`) take their port values from `syn/pvl_ports.sdc`. A unit
port faces a register of the neighbouring unit on the same clock, except on
the connections that have logic on both sides (below). Inputs change from
30 ps (the clock-to-output time of the fastest flip-flop at the fast corner)
to 375 ps after the edge. Outputs must arrive 375 ps before the next edge and
may change from 10 ps after it (the flip-flop's hold time at the fast
corner). Setup uncertainty is 50 ps and hold uncertainty 20 ps, because
period jitter does not enter a hold check. Every input is driven by a
`BUFx2_ASAP7_75t_R`, and every output drives 81 fF, which is a flip-flop's
D pin behind a wire across the block: 87,000 um2 of cells at 40%
utilization fill a core 466 um on a side, and the platform's signal wires
hold 0.173 fF/um. No path is false.

A unit layout times its ports from the clock pin of one flip-flop of the
unit, so the neighbour's clock arrives with the latency of the unit's own
clock tree. The block's constraints time the same values from the ideal
clock edge, because synthesis, the equivalence check and the netlist
simulation have no clock tree, and there the two are the same. If you lay
out the block whole, time its ports from the clock at its registers, as
the unit constraints do.

Where a unit output comes from logic and the unit input that reads it goes
into logic, the two layouts share the period instead of each assuming a
register on the other side. `make port-splits` finds these connections in
the block netlists of `make synth` of both builds (buffers and inverters
count as wire) and writes `syn/pvl_port_splits.sdc`, which gives the
driving unit an output delay and the receiving unit an input delay that
leave 155 ps between them for the wire across the block, cut into four by
repeaters. The boundary divides the longest path through the connection in
proportion to the logic depth of each unit on it, with the unit's other
ports register-facing, so every part keeps a share of the spare time. A
unit synthesized alone takes the same budgets. Run `make synth` and
`make port-splits` again when the logic next to a unit port changes.

| Driving unit | Output | Receiving unit | Input | Output delay (ps) | Input delay (ps) |
|---|---|---|---|---|---|
| `pvl_regs` | `tbl_wr` | `pvl_demapper` | `tbl_wr` | 605 | 1425 |
| `pvl_regs` | `tbl_rd` | `pvl_demapper` | `tbl_rd` | 575 | 1455 |
| `pvl_regs` | `lut_wr`, `lut_rd` | `pvl_led_lut` | `lut_wr`, `lut_rd` | 525 | 1505 |
| `pvl_regs` | `commit_req` | `pvl_afe_front` | `commit_req` | 1470 | 560 |
| `pvl_demapper` | `tbl_rdata` | `pvl_regs` | `tbl_rdata` | 1200 | 830 |
| `pvl_led_lut` | `lut_rdata` | `pvl_regs` | `lut_rdata` | 1130 | 900 |
| `pvl_led_lut` | `lut_ready` | `pvl_regs` | `lut_ready` | 615 | 1415 |
| `pvl_afe_front` | `commit_take` | `pvl_regs` | `commit_take` | 820 | 1210 |
| `pvl_gap_hold` | `gap_open` | `pvl_afe_front` | `gap_open` | 1230 | 800 |
| `pvl_seq` | `ev_hdr_err` | `pvl_regs` | `ev_hdr_err` | 470 | 1560 |
| `pvl_seq` | `ev_frame_ok` | `pvl_regs` | `ev_frame_ok` | 935 | 1095 |
| `pvl_detect` | `det_busy` | `pvl_seq` | `det_busy` | 770 | 1260 |
| `pvl_llr_out` | `llr_idle` | `pvl_seq` | `llr_idle` | 1070 | 960 |
| `pvl_stats_report` | `rpt_idle` | `pvl_seq` | `rpt_idle` | 1300 | 730 |
| `pvl_chest` | `sco_err`, `pg_slope` | `pvl_sco`, `pvl_eq_track` | `sco_err`, `pg_slope` | 935 | 1095 |
| `pvl_chest` | `sco_err_valid`, `pg_valid` | `pvl_sco`, `pvl_eq_track` | `sco_err_valid`, `pg_valid` | 1170 | 860 |
| `pvl_chest` | `pg_gain_re`, `pg_gain_im` | `pvl_eq_track` | `pg_gain_re`, `pg_gain_im` | 935 | 1095 |

The channel estimator's `sco_err` and `pg_slope` carry the same value, as
do `sco_err_valid` and `pg_valid`, so synthesis drives both readers from
either port, and both ports take the budget. The depth comes from a netlist
in which synthesis slowed logic that had spare time to save area, so the
estimate can overstate a path. It puts the table window strobes (`tbl_wr`,
`tbl_rd`) through the demapper at 1962 and 1917 ps, over the period, and
`make port-splits` notes them. Both sides meet their budgets in the unit
layouts below.

Setup and hold are checked at the slow (WC) and the fast (BC) corner on the
routed layout with extracted parasitics. A layout passes when the router
reports no DRC violation, `check_wiring` finds no open or unrouted net, and
no slack is negative at either corner. A missing or
unparsed report section fails the check.

The table gives the results with the commit that each layout was made
from. The units laid out from c94aca0 have the same RTL files and port
budgets in 181d14b. The routed netlist column is the result of
`make equiv UNIT=name ROUTED=1`: the routed netlist is proved equal to the
RTL with free registers, and equal to the synthesis netlist that it was
laid out from, register by register. The channel estimator's direct
proof does not decide within its budget (the RAM macro pins and four
registers that the checker cannot pair stay open), so `make equiv
UNIT=pvl_chest ROUTED=1 VIA_SYNTHESIS=1` proves it in two steps: the synthesis netlist it was laid
out from against the RTL, and the routed netlist against that netlist
register by register. The pairing of the RTL's registers with those of
synthesis stays open, because synthesis merges and removes registers. Cell
area includes the macros. Port delays are the same at both corners, so the
worst setup path of a unit with split ports often ends or starts at such a
port at the fast corner. Every unit meets hold at the common margin with no
setting of its own, and no path needed a change of the RTL or of the clock.

| Unit | Build | RTL commit | Cell area (um2) | Setup slack WC / BC | Hold slack WC / BC | Input hold slack WC / BC | Routed netlist | Result |
|---|---|---|---|---|---|---|---|---|
| Gap hold | DCO | 181d14b | 90 | +92.0 / +154.8 ps | +36.9 / +19.7 ps | +36.9 / +20.4 ps | proved | met |
| SCO loop | DCO | c94aca0 | 429 | +422.9 / +680.4 ps | +36.2 / +19.5 ps | +36.2 / +21.8 ps | proved | met |
| DC bias | DCO | c94aca0 | 563 | +566.0 / +1163.8 ps | +37.7 / +19.9 ps | +37.7 / +20.2 ps | proved | met |
| Sequencer | DCO | 181d14b | 1,666 | +411.0 / +492.4 ps | +31.9 / +17.9 ps | +31.9 / +19.5 ps | proved | met |
| Sequencer | ACO | 181d14b | 1,633 | +444.5 / +506.4 ps | +39.8 / +18.6 ps | +39.8 / +20.1 ps | proved | met |
| Sample buffer | DCO | c94aca0 | 1,715 | +593.3 / +1046.5 ps | +32.8 / +19.2 ps | +32.8 / +19.2 ps | proved | met |
| Resampler | DCO | c94aca0 | 1,913 | +404.5 / +983.0 ps | +33.3 / +18.6 ps | +33.3 / +18.8 ps | proved | met |
| AFE front | DCO | 181d14b | 3,475 | +59.4 / +129.4 ps | +43.4 / +18.1 ps | +43.4 / +21.6 ps | proved | met |
| AFE front | ACO | 181d14b | 3,453 | +63.1 / +130.4 ps | +38.0 / +19.4 ps | +38.0 / +21.2 ps | proved | met |
| LED LUT | DCO | 181d14b | 3,534 | +29.0 / +160.6 ps | +37.0 / +8.5 ps | +37.0 / +8.5 ps | proved | met |
| Pilot tracking | DCO | c94aca0 | 3,947 | +157.5 / +663.5 ps | +39.2 / +16.9 ps | +39.2 / +19.0 ps | proved | met |
| LLR output | DCO | 181d14b | 4,684 | +351.6 / +560.6 ps | +36.8 / +18.6 ps | +36.8 / +18.6 ps | proved | met |
| Detection | DCO | 181d14b | 4,720 | +357.7 / +798.1 ps | +24.3 / +16.1 ps | +24.3 / +16.1 ps | proved | met |
| Detection | ACO | 181d14b | 4,715 | +371.2 / +814.9 ps | +35.8 / +17.9 ps | +35.8 / +19.9 ps | proved | met |
| Register file | DCO | 181d14b | 4,808 | +106.3 / +188.5 ps | +41.2 / +19.7 ps | +41.2 / +20.9 ps | proved | met |
| Register file | ACO | 181d14b | 4,813 | +83.2 / +190.8 ps | +43.2 / +18.0 ps | +43.2 / +21.5 ps | proved | met |
| Demapper | DCO | 181d14b | 5,426 | +36.7 / +180.7 ps | +39.7 / +16.8 ps | +39.7 / +20.5 ps | proved | met |
| Demapper | ACO | 181d14b | 5,430 | +64.2 / +199.2 ps | +35.8 / +15.2 ps | +35.8 / +16.7 ps | proved | met |
| Statistics and report | DCO | 181d14b | 5,991 | +232.3 / +384.1 ps | +37.7 / +18.1 ps | +37.7 / +19.7 ps | proved | met |
| Statistics and report | ACO | 181d14b | 5,976 | +188.7 / +383.9 ps | +30.6 / +17.5 ps | +30.6 / +18.1 ps | proved | met |
| Equalizer | DCO | c94aca0 | 10,354 | +226.8 / +885.1 ps | +35.3 / +14.2 ps | +35.3 / +19.0 ps | proved | met |
| Equalizer | ACO | c94aca0 | 10,249 | +207.5 / +908.5 ps | +31.2 / +15.8 ps | +31.2 / +18.6 ps | proved | met |
| FFT | DCO | c94aca0 | 11,038 | +340.4 / +969.3 ps | +38.6 / +9.3 ps | +38.6 / +22.0 ps | proved | met |
| Channel estimation | DCO | c94aca0 | 32,100 | +205.1 / +473.7 ps | +35.8 / +12.8 ps | +40.3 / +22.0 ps | proved through synthesis (994 s) | met |
| Channel estimation | ACO | c94aca0 | 32,137 | +172.6 / +513.9 ps | +43.2 / +14.9 ps | +43.2 / +20.4 ps | proved through synthesis (1130 s) | met |

The per-unit worst slack of the whole-design synthesis (`make synth`,
`build/synth/acoN/units.rpt`, commit 181d14b) is taken before any
buffering, with ideal clocks and wire loads by fan-out alone, and the 81 fF
of a block output sits on the cell that drives it. It is negative in eleven
units in at least one build, by up to 314 ps in the statistics unit of the
ACO build (`weakness:unit-timing` in `dv/known_issues.list` gives every
figure). Every one of these units meets the clock in its own layout above.

The full design has not been placed and routed, and no netlist of the full
design has been proved equal to the RTL.

## Netlist simulation of the top

`make synth` writes the netlist of the whole design for each build, and
`make top-netlist-sim TEST=name BUILD=n` runs a top-level test on it with
the ASAP7 cell models and every register starting unknown. It fails on a
control output of the top (`m_llr_tvalid`, `m_llr_tlast`, `m_rpt_tvalid`,
`m_rpt_tlast`, `s_apb_pready`, `s_apb_pslverr`, `m_gain_apply`, `irq`) that
is unknown on a clock after the first reset. Only the checkers on the ports
of the top and of the register file bind to this netlist.

| Test | Target | Measured | Measured by |
|---|---|---|---|
| `top_clean_mod2`, DCO netlist (commit 181d14b) | passes, every control output known after the reset | `TEST PASSED`, 496 of 497 LLR beats checked bit for bit as on the RTL, `L_FIX` 4096, no control output unknown after the reset (122 s) | `make synth`, `make top-netlist-sim TEST=top_clean_mod2 BUILD=0` |
| `top_clean_mod2_aco`, ACO netlist (commit 181d14b) | the same | `TEST PASSED`, 240 of 241 LLR beats checked bit for bit, `L_FIX` 4096, no control output unknown after the reset (127 s) | `make synth`, `make top-netlist-sim TEST=top_clean_mod2_aco BUILD=1` |

`make netlist-sim UNIT=name TEST=test` runs a unit test on the unit's gate
netlist. Where a unit holds RAM wrappers or other modules that carry bound
checkers, a second synthesis keeps them as modules of their own, so those
checkers run on the netlist, and it is proved equal to the RTL. 26 unit tests of 15 units
pass this way, `chest_dco`, `chest_aco`, `llr_out_directed` and
`regs_directed` among them. Each ran on the RTL commit that the
verification plan gives for its row (Gate-level simulation and
equivalence). The demapper, statistics and AFE front rows ran on the
release's RTL. The unit files of the other rows' commits are the release's,
except for the form of detection's peak spacing register and, in
`rtl/pvl_defs.vh`, the VERSION register macros and four configuration bus
bits, which those units do not read.

## Known issues

Every known issue stands in `dv/known_issues.list`, one line and a reason
each. The list holds no known data corruption and no hang. In short:

- The frame-start target is missed (74.6% and 67.7% of 504 frames, with
  `SCO_EN` set on every channel). With the loop on, a frame of up to 20 data
  symbols takes most of its rate from its own three symbols, and the rounding of the offset to 1/64
  sample, the same step as the target, adds to the fit's error. The short
  preamble as a fourth symbol of the fit is specified and in the model,
  which projects 93.3% and 88.2% with the loop on, and is not built in the RTL. Training
  symbols with more energy are not built.
- The EVM target is met on every frame of the seeded tests, but an
  8-symbol frame at 30 dB has little margin against its own spread: on
  three other stimulus streams per test, 1 of 30 runs misses a check by
  0.37 dB.
- The ACO runs at 30 dB and +/-100 ppm (header and tracking bounds) exceed
  their bounds, because the model's channel aliases the zero clip onto the
  odd subcarriers. On the flat channel three ACO symbols exceed the
  tracking bound by up to 5.5 dB, because their drive peaks above the
  upper rail in one or two samples. Such a clip puts the same error on
  every subcarrier of the symbol, and the bound takes the clipping term
  as independent draws per subcarrier.
- Per-unit synthesis before buffering shows negative slack in eleven units
  in at least one build, although every unit meets the clock in its own
  layout and the layout estimate of the whole design meets it. The full
  design has not been laid out, so the connections with logic on both
  sides meet the clock only as far as their budgets hold, and the netlist
  of `pvl_top` has not been proved equal to the RTL.
- The AGC steps only after frames that detection accepts, so a link whose
  frames cannot be detected at the current code never steps. Software sets
  a starting code with `MANUAL_CODE` when the level is not known. A step
  that a false alarm delays can settle in the next frame's guard blocks.
- A report EVM field of a subcarrier whose errors all lean one way can lie
  up to about one quarter dB from the exact EVM at the bottom of the
  field's range, from the small offset of the decided point. No test drives
  such a bias.
- Most top-level tests that watch the equalizer compare its points with
  the model's bit-exact path only over the last symbols of each frame,
  because the model runs a frame once the stream has passed its end. Only
  the `top_eq_full_scale` rows compare every bin. With every bin kept in
  all 58 such rows, no point differed.
- `L_FIX` holds only while the ADC port takes a sample in every clock. A
  pause inside a frame delays the symbols behind it, which then leave as
  soon as they can, but a pause whose length lies a little below a
  multiple of 65,536 clocks can hold one symbol's EOS beat for up to 8,191
  clocks. No test drives ADC gaps with `SCO_EN` set.
- The one-bit epoch on the samples can end a commit drain early when the
  AFE takes a commit less than 2,048 samples after one taken while the
  receiver was disabled. The samples concerned belong to no accepted frame.
  A soft reset can leave one report uncounted in `CNT_RPT_DROP`.

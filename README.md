# Pamplona-VLC

Pamplona-VLC is a receive baseband for visible-light OFDM. It takes one
12-bit photodiode ADC sample per clock at 533.33 MHz, finds frames, tracks the
sampling-clock offset, equalizes up to 511 subcarriers and hands signed 8-bit
LLRs to an LDPC decoder over AXI4-Stream, with a per-frame report on a second
stream. It is written in Verilog-2005 for ASAP7 and ships in two builds from
one source tree, DCO-OFDM (`ACO_BUILD = 0`) and ACO-OFDM (`ACO_BUILD = 1`).

```
 ADC -> afe_front -+-> sample_buffer -> led_lut -> resampler -> dc_bias -> fft -> chest -> equalizer -> demapper -> llr_out -> LLR stream
                   |                                  ^                            |                       |
                   +-> detect ------> seq ------------+----------------------------+--> sco               +--> stats_report -> report stream
 TIA gain <- afe_front (AGC)          regs (APB) configures every unit
```

## Features

These work today and are covered by the tests named in `doc/verification.rst`.

- ADC offset removal, saturation counts, TIA gain compensation switched exactly
  `GAIN_DELAY` samples after the gain strobe, AGC with gain changes only in
  gaps, guard background and per-symbol background tracking, fine gain.
- Two-bank piecewise-linear LED post-distortion LUT loaded over APB, with
  bypass as the reset default, and window reads that wait while the datapath
  reads the addressed bank.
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
- Max-log LLRs for 1 to 10 bits per subcarrier, modulation codes and four
  loading tables in two banks.
- LLR stream with header beat, symbol markers, a 640-beat buffer, the last beat
  of every symbol released at a fixed latency, and a clean drop on overflow,
  with every owed abort beat written ahead of any later beat.
- Header descrambling, soft combining and CRC, a header deadline at B + 9216
  that ends a frame whose header never comes, frame records for two frames in
  flight with a count of dropped candidates, back-to-back frames, report
  stream with per-subcarrier SNR and EVM.
- APB4 register file with shadow registers, the TIA gain table and the link
  calibration table committed at a gap sample and carried as an epoch tag, so
  no configuration swap lands inside a frame.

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
| `dv/known_issues.list` | every known issue, one line and a reason each |

## Checks

Run the checks that continuous integration runs with:

```
make ci
```

This runs `tools-check` (the lint, simulation and synthesis tools are installed; the proofs check their own), `lint`
(Verilator `-Wall` and slang on both builds, and the add-chain audit, which
fails on any carry chain or product over 24 bits in one stage in any RTL
file, in a flat elaboration and in one that keeps the hierarchy), `test`
(unit and top-level tests in the simulator, directed and random on fixed
seeds, every LLR and report beat against the reference model), `elab`
(synthesis reads each build and refuses latches, combinational loops,
undriven and multiply driven nets), `formal` (SymbiYosys proofs of the
ordering, ownership and bound properties under `formal/`) and `mutants`
(deliberate one-line faults applied to copies of the RTL, each run against
its unit's tests). A test or proof that fails and is named in
`dv/known_issues.list` is reported as `KNOWN` and does not fail the run; an
undecided proof is never counted as a pass.

`make coverage` builds every testbench in Verilator, runs every test of the
list, merges both builds and fails below 90% line or branch coverage of
`rtl/` or on any cover point that no test hits (verification plan,
Coverage). It is not part of `make ci` yet, because it has not completed a
whole pass and several tests fail only under Verilator (known issues).

The tool commands sit in `tools/`. `make synth` synthesizes both builds,
`make pnr` lays out every unit and `make pnr-unit UNIT=name` one unit,
`make equiv-pnr` proves the routed netlists and `make top-netlist-sim` runs
a top-level test on the synthesized netlist; these run outside continuous
integration.

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' own figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| `L_FIX`, last raw sample of a data symbol to its last LLR beat | fixed, the same for every loading, build and SCO | 4096 clocks for MOD 0 to 10 in both builds and with SCO on | `make test` (`top_lfix`, `top_lfix_aco`, `top_lfix_sco`) |
| Residual timing error at +/-100 ppm over 2,000 symbols | under 1/32 sample RMS | 0.0087 to 0.0088 sample RMS, 0.0089 to 0.0091 with flicker or an ambient step | `make test` (`top_sco_sweep_*`) |
| Frame-start timestamp at 15 dB, 504 frames over six channels, half of them one-symbol frames | within 1/64 sample in 99% of 500 frames | missed: 459 of 504 (91.1%) in the DCO build and 442 of 504 (87.7%) in the ACO build; 96.4 to 98.8% on the flat, LED and flicker channels, 59.5 to 79.8% at +/-100 ppm | `make test` (`top_time_target`, `top_time_target_aco`) |
| Equalized EVM against the clipping-aware double-precision model at 30 dB | within 0.5 dB with clipping at both rails | met on every frame of the DCO runs at drive sigma 0.17, 0.20 and 0.25 (worst 0.40, 0.33 and 0.37 dB) and of the ACO run at sigma 0.40 (0.39 dB); missed on one frame of the ACO run at sigma 0.45 (0.58 dB) and of the runs whose data clip harder than the training (0.53 and 0.72 dB) | `make test` (`top_eq_evm_clip_*`, `top_eq_dr14`, `top_eq_dr14_aco`) |
| LLRs and report beats against the reference model's fixed-point path | bit-exact | every LLR and report beat of the frame tests, with the sampling-clock offset on and off, zero-forcing and MMSE, modulation codes 1 to 10 and loading tables; in the random regression every frame but 17 of 400 with SCO on, each ended by an LLR drop that the model does not follow | `make test` (`top_clean_mod2`, `top_mod_sweep`, `top_sco_sweep_*`, `top_eq_mmse_sco`, `top_random_*`) |
| Bit errors of 1024-QAM at +100 ppm and 45 dB | within the model's limit (3.1e-2, with the Farrow error) | 6.1e-3 | `make test` (`top_sco_qam1024`) |
| Missed frames at 15 dB with the reset `XCORR_THRESH` | none stated; for the reset value | 0 of 200 in both builds on the flat channel and at +/-100 ppm | `make test` (`top_detect_rate_*`) |
| Header peak-to-average ratio, median of 100 frames | close to that of data | 10.0 dB against 10.5 dB for QPSK data (DCO), 9.7 against 10.0 dB (ACO); 21.1 and 17.4 dB before scrambling | `make test` (`dv/model/check_tx.py`) |
| Formal proofs | every proof decided and passing | 15 of 16 pass; `llr_order` stays undecided at 300 s (known issue) | `make formal` |
| Mutants | every row killed or proved, at most two waived | 53 rows: 48 killed, 4 proved equivalent, 1 waived | `make mutants` |
| Line and branch coverage of `rtl/`, both builds | 90% each, every cover point hit | not complete: 97.9% of lines and 98.8% of branches over 131 of the 151 tests of an earlier list, 4 of 74 cover-point bins unhit | `make coverage` |
| Synthesis, DCO build (current RTL) | 533.33 MHz | 421,127 cells, 82,914 um2, 74 macros, +38 ps by the layout estimate at the slow corner | `make synth` |
| Synthesis, ACO build (current RTL) | 533.33 MHz | 417,894 cells, 82,701 um2, +34 ps by the layout estimate | `make synth` |

## Unit layouts

The design has about 425,000 cells, so each unit is synthesized alone and
placed and routed on ASAP7 at 533.33 MHz (1.875 ns), every one from
`syn/config.mk` and `syn/pvl_unit.sdc` with the same settings, hold included
(`HOLD_SLACK_MARGIN` of 20 ps). Lay out every unit with `make pnr-export` and
then `make pnr` in the exported tree `build/tree_COMMIT`, which holds the
committed RTL while you edit. It lays out the 15 units in the DCO build and
then the eight units that take `ACO_BUILD` in the ACO build, two at a time.
Lay out one unit with `make pnr-unit UNIT=name` (add
`UNIT_PARAM=ACO_BUILD=1` for the ACO build). The steps and the reports are
described in `tools/README.rst`.

The constraints stand for a register of the neighbouring unit on the same
clock at every port. Port delays are timed from the clock pin of one
flip-flop of the unit, so the neighbour's clock arrives with the latency of
the unit's own clock tree. Inputs change from 30 ps (the clock-to-output time
of the fastest flip-flop at the fast corner) to 375 ps after that edge.
Outputs must arrive 375 ps before the next edge and may change from 10 ps
after it (the flip-flop's hold time at the fast corner). Setup uncertainty is
50 ps and hold uncertainty 20 ps, because period jitter does not enter a hold
check. No path is false. Setup and hold are checked at the slow (WC) and the
fast (BC) corner on the routed layout with extracted parasitics. A layout
passes when the router reports no DRC violation, `check_wiring` finds no open
or unrouted net, and no slack is negative at either corner. A missing or
unparsed report section fails the check.

The table gives the results with the commit of the RTL each was measured on.
The RTL of every unit but the demapper is the same at 662debd and eb3149e.
The routed netlist column is the result of `make equiv UNIT=name ROUTED=1`,
run in the same tree for each layout as it finished (`make equiv-pnr` runs
them all in turn). The routed netlist is
proved equal to the RTL with free registers, and equal to the synthesis
netlist that it was laid out from, register by register. The pairing of the
RTL's registers with those of synthesis stays open, because synthesis merges
and removes registers. Cell area includes the macros. Every unit meets hold
at the common margin, the detection unit included, with no setting of its
own, and no path needed a change of the RTL or of the clock.

| Unit | Build | RTL commit | Cell area (um2) | Setup slack WC / BC | Hold slack WC / BC | Input hold slack WC / BC | Routed netlist | Result |
|---|---|---|---|---|---|---|---|---|
| SCO loop | DCO | 662debd | 424 | +418.6 / +1086.5 ps | +31.7 / +19.1 ps | +31.7 / +19.1 ps | proved | met |
| DC bias | DCO | 662debd | 543 | +561.0 / +1162.6 ps | +31.3 / +18.5 ps | +31.3 / +21.1 ps | proved | met |
| Sample buffer | DCO | eb3149e | 1,711 | +602.1 / +1050.5 ps | +34.1 / +19.5 ps | +34.1 / +19.5 ps | proved | met |
| Sequencer | DCO | eb3149e | 1,595 | +607.9 / +890.0 ps | +42.1 / +16.5 ps | +42.1 / +22.5 ps | proved | met |
| Sequencer | ACO | eb3149e | 1,557 | +592.5 / +908.2 ps | +38.7 / +18.7 ps | +38.7 / +18.8 ps | proved | met |
| Resampler | DCO | eb3149e | 1,914 | +426.6 / +1021.1 ps | +38.7 / +17.5 ps | +38.7 / +20.9 ps | proved | met |
| LED LUT | DCO | eb3149e | 3,511 | +343.7 / +922.6 ps | +17.4 / +14.4 ps | +17.4 / +14.4 ps | proved | met |
| AFE front | DCO | eb3149e | 3,374 | +108.5 / +794.6 ps | +45.6 / +18.4 ps | +45.6 / +20.6 ps | proved | met |
| AFE front | ACO | eb3149e | 3,351 | +170.7 / +813.5 ps | +39.0 / +18.6 ps | +39.0 / +22.1 ps | proved | met |
| LLR output | DCO | eb3149e | 4,654 | +620.1 / +997.6 ps | +27.9 / +17.4 ps | +27.9 / +17.4 ps | proved | met |
| Register file | DCO | eb3149e | 4,471 | +403.3 / +745.5 ps | +27.8 / +17.8 ps | +27.8 / +20.1 ps | proved | met |
| Register file | ACO | eb3149e | 4,334 | +394.9 / +735.8 ps | +35.3 / +18.2 ps | +35.3 / +19.8 ps | proved | met |
| Detection | DCO | eb3149e | 4,794 | +407.1 / +989.7 ps | +36.9 / +16.7 ps | +36.9 / +18.9 ps | proved | met |
| Detection | ACO | eb3149e | 4,783 | +418.3 / +969.8 ps | +42.0 / +16.6 ps | +42.0 / +20.4 ps | proved | met |
| Demapper | DCO | eb3149e | 5,260 | +326.0 / +1099.6 ps | +39.5 / +18.2 ps | +39.5 / +20.9 ps | proved | met |
| Demapper | ACO | eb3149e | 5,258 | +319.1 / +1096.0 ps | +47.9 / +15.8 ps | +47.9 / +22.1 ps | proved | met |
| Statistics and report | DCO | eb3149e | 7,251 | +343.7 / +888.1 ps | +41.7 / +15.8 ps | +41.7 / +20.7 ps | proved | met |
| Statistics and report | ACO | eb3149e | 7,210 | +239.2 / +833.7 ps | +29.6 / +18.0 ps | +29.6 / +18.3 ps | proved | met |
| Equalizer | DCO | eb3149e | 9,310 | +147.0 / +894.6 ps | +28.1 / +14.7 ps | +28.1 / +17.4 ps | proved | met |
| Equalizer | ACO | eb3149e | 9,314 | +172.3 / +910.8 ps | +27.2 / +15.6 ps | +27.2 / +17.7 ps | proved | met |
| FFT | DCO | eb3149e | 11,051 | +343.4 / +1107.8 ps | +11.9 / +11.5 ps | +11.9 / +11.5 ps | proved | met |
| Channel estimation | DCO | eb3149e | 34,713 | +186.3 / +832.0 ps | +26.3 / +13.0 ps | +26.3 / +18.1 ps | proved | met |
| Channel estimation | ACO | eb3149e | 34,877 | +198.4 / +840.2 ps | +27.7 / +13.7 ps | +27.7 / +17.8 ps | proved | met |

The per-unit worst slack of the whole-design synthesis (`make synth`,
`build/synth/acoN/units.rpt`) is taken before any buffering, with ideal
clocks and wire loads by fan-out alone. On the current RTL it is negative in
nine units in at least one build (DCO / ACO, failing endpoints in brackets):
channel estimation -155.5 (151) / -147.6 (212) ps, equalizer -138.8 (96) /
-125.9 (57) ps, demapper -132.9 (31) / -90.9 (23) ps, FFT -95.7 (45) /
-114.2 (60) ps, sequencer -78.5 (69) ps in ACO, SCO loop -46.7 (6) ps in
ACO, AFE front -27.0 (14) / -39.6 (29) ps, detection -17.1 (3) ps in DCO
and LED LUT -7.9 (1) ps in ACO. It is listed under `weakness:unit-timing`
in `dv/known_issues.list`. The unit layouts in the table above were made on
earlier RTL (commits in the table); the control-state resets, the
effective-SNR terms, the estimator split, the banked memories, the narrow
products and the LLR output's drop rules came after them, and those units
have not been laid out again.

The full design has not been placed and routed, and no netlist of the full
design has been proved equal to the RTL.

## Netlist simulation of the top

`make synth` writes the netlist of the whole design for each build, and
`make top-netlist-sim TEST=name BUILD=n` runs a top-level test on it with
the ASAP7 cell models and every register starting unknown. It fails on a
control output of the top (`m_llr_tvalid`, `m_llr_tlast`, `m_rpt_tvalid`,
`m_rpt_tlast`, `s_apb_pready`, `s_apb_pslverr`, `m_gain_apply`, `irq`) that
is unknown on a clock after the first reset. Only the checkers on the ports
of the top and of the register file bind to the netlist. The RAM wrapper
checkers do not, so on the netlist their checks are left to the frame
comparison against the model, which sees a RAM fault only where it changes
an LLR or a report of the test.

| Test | Target | Measured | Measured by |
|---|---|---|---|
| `top_clean_mod2`, DCO netlist (current RTL) | passes, every control output known after the reset | `TEST PASSED`, 496 of 497 LLR beats checked bit for bit as on the RTL, `L_FIX` 4096, no control output unknown after the reset (93 s) | `make synth`, `make top-netlist-sim TEST=top_clean_mod2 BUILD=0` |
| `top_clean_mod2_aco`, ACO netlist (current RTL) | the same | `TEST PASSED`, 240 of 241 LLR beats checked bit for bit, `L_FIX` 4096, no control output unknown after the reset (159 s) | `make synth`, `make top-netlist-sim TEST=top_clean_mod2_aco BUILD=1` |

The unit tests `llr_out_directed` and `regs_directed` still cannot run on
the unit netlists. The top-level netlist run passes LLR beats through the
LLR output and programs registers over APB, but it does not reach the
overflow drop of the LLR output or the register cases of `regs_directed`,
so their gap stays open.

The channel estimation and statistics rows were laid out before the
training stash moved to even and odd banks, the leakage delay to the
streaming RAM and the statistics SNR words to one port. Counted from the
RTL, not yet laid out, the channel estimator now holds 7 x fakeram7_64x25,
8 x fakeram7_256x32 and 4 x fakeram_512x8, and the statistics
8 x fakeram7_256x32 and 4 x fakeram_512x8.

## Known issues

Every known issue stands in `dv/known_issues.list`, one line and a reason
each. In short:

- The frame-start target is missed (91.1% and 87.7% of 504 frames), mostly
  at +/-100 ppm, where a one-symbol frame takes its rate from its own three
  symbols. The short preamble as a fourth symbol of the fit and a training
  sequence with more energy are not built.
- The EVM target is missed on three frames (0.53 to 0.72 dB) whose LLRs
  equal the bit-exact model, most likely from the specified per-symbol pilot
  estimate. The effective SNR leaves that estimate's error out, and a few
  subcarriers and blocks at +100 ppm and in the 30 dB header runs lie just
  past their bounds, for causes not traced.
- In the random regression, frames ended by an LLR drop with the
  sampling-clock offset on differ from the model in report fields, because
  the model does not follow such a drop. Statistical tests near their limits
  move when the testbench's random streams move.
- `make coverage` runs outside `make ci`: it has not completed a whole pass
  and some tests fail only under Verilator. One proof (`llr_order`) stays
  undecided.
- Nine units show negative slack in the per-unit synthesis figures before
  buffering, although the layout estimate of the whole design meets the
  clock. The unit layouts predate the latest RTL changes, and the full
  design has not been laid out. The RAM wrapper checkers do not bind to
  netlists, and two unit tests cannot run on them.

The test runner and the proof runner report listed failures as `KNOWN` and do
not fail on them.

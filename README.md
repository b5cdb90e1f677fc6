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
  with link phase calibration.
- Equalizer with the effective SNR per subcarrier as a 16-bit float (-18 to
  72 dB). With `MMSE_EN` the clip unit adds the Bussgang clip ratio of each
  data symbol and its clipping noise, from the clip levels, the bias and the
  window variance, and the SNR takes the channel-estimation error and the
  Farrow interpolation error at the loop's rate.
- Max-log LLRs for 1 to 10 bits per subcarrier, modulation codes and four
  loading tables in two banks.
- LLR stream with header beat, symbol markers, a 640-beat buffer, the last beat
  of every symbol released at a fixed latency, and a clean drop on overflow.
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

This runs `lint` (Verilator `-Wall` and slang on both builds, and the
add-chain audit, which fails on any carry chain over 24 bits in one stage), `test` (unit
and top-level tests in the simulator), `elab` (synthesis reads each build and
refuses latches, combinational loops, undriven and multiply driven nets) and
`mutants` (deliberate one-line faults applied to copies of the RTL, each run
against its unit's tests). The tool commands sit in `tools/`. `make synth`
synthesizes both builds and `make pnr-unit UNIT=name` lays out one unit; both
run outside continuous integration. `make formal` runs the SymbiYosys proofs
under `formal/` (see the verification plan, Formal proofs); it is not part of
`make ci` yet.

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' own figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| `L_FIX`, last raw sample of a data symbol to its last LLR beat | fixed, the same for every loading, build and SCO | 4096 clocks for MOD 0 to 10 in both builds and with SCO on | `make test` (`top_lfix`, `top_lfix_aco`, `top_lfix_sco`) |
| Residual timing error at +/-100 ppm over 2,000 symbols | under 1/32 sample RMS | 0.0085 to 0.0089 sample RMS, 0.0084 to 0.0098 with flicker or an ambient step | `make test` (`top_sco_sweep_*`) |
| Frame-start timestamp at 15 dB, 504 frames over six channels | within 1/64 sample in 99% of 500 frames | missed: 93.1% in the DCO build and 89.1% in the ACO build; 98 to 100% on the flat, LED and flicker channels, 64 to 82% at +/-100 ppm | `make test` (`top_time_target`, `top_time_target_aco`) |
| Equalized EVM against the clipping-aware double-precision model at 30 dB | within 0.5 dB with clipping at both rails | DCO: 0.29, 0.49 and 0.38 dB at drive sigma 0.17, 0.20 and 0.25; ACO: 0.54 dB at sigma 0.40 (missed by one frame) and 0.37 dB at sigma 0.45; the reports' EVM within 0.35 dB of the measured one | `make test` (`top_eq_evm_clip_*`) |
| LLRs against the reference model's fixed-point path | bit-exact | every LLR of the frame tests with the sampling-clock offset off, zero-forcing and MMSE, modulation codes 1 to 10 and loading tables | `make test` (`top_clean_mod2`, `top_mod_sweep`, `top_table`, `top_qam1024`, `top_eq_mmse_sweep`) |
| Bit errors of 1024-QAM at +100 ppm and 45 dB | within the model's limit (3.1e-2, with the Farrow error) | 6.0e-3 to 6.5e-3 (9.5e-3 to 9.8e-3 before the leakage subtraction and the pilot subset) | `make test` (`top_sco_qam1024`) |
| Missed frames at 15 dB with the reset `XCORR_THRESH` | none stated; for the reset value | 0 of 200 in both builds on the flat channel and at +/-100 ppm | `make test` (`top_detect_rate_*`) |
| Header peak-to-average ratio, median of 100 frames | close to that of data | 10.0 dB against 10.5 dB for QPSK data (DCO), 9.7 against 10.0 dB (ACO); 21.1 and 17.4 dB before scrambling | `make test` (`dv/model/check_tx.py`) |
| Synthesis, DCO build | 533.33 MHz | 425,172 cells, 86,372 um2 with macros, +52 ps by the layout estimate at the slow corner | `make synth` |
| Synthesis, ACO build | 533.33 MHz | 423,138 cells, 86,291 um2 with macros, +9 ps by the layout estimate | `make synth` |

## Unit layouts

Each unit below was synthesized alone and placed and routed on ASAP7 at
533.33 MHz (1.875 ns) with `syn/config.mk` and `syn/pvl_unit.sdc`
(`make pnr-unit UNIT=name`). Setup is timed at the slow corner and hold at
the fast corner. Every unit routed every net with no router DRC violation
and has no negative setup or hold slack. Cell area includes the macros. The
unit constraints leave the hold of input ports to the full layout, which
has not been run, and the register file is laid out at 25% utilization
because its 5,094 pins need a larger die than its cells do.

The last column is the unit's worst slack in the synthesis of the whole
design (`make synth`, `build/synth/acoN/units.rpt`), DCO and ACO build. It
is taken before any buffering, with ideal clocks and wire loads by fan-out
alone, so it is more pessimistic than the layout estimate of the same run
and than the routed layouts. Nine units show negative slack there in at least
one build, with the count of failing endpoints in brackets. These figures
move by up to about 150 ps between runs whose logic differs only in other
units, because synthesis trades the time its layout estimate leaves over for
area.

| Unit | Make target | Macros | Cell area (um2) | Setup slack | Hold slack | Synthesis slack, DCO / ACO |
|---|---|---|---|---|---|---|
| Sample buffer | `make pnr-unit UNIT=pvl_sample_buffer` | 4 x fakeram7_256x34 | 1,759 | +681.9 ps | +19.8 ps | +569.6 ps / +478.7 ps |
| AFE front | `make pnr-unit UNIT=pvl_afe_front` | none | 4,105 | +241.0 ps | +16.6 ps | +4.9 ps / -17.9 ps (2) |
| DC bias | `make pnr-unit UNIT=pvl_dc_bias` | none | 642 | +506.8 ps | +17.8 ps | +154.8 ps / +202.6 ps |
| LED LUT | `make pnr-unit UNIT=pvl_led_lut` | 8 x fakeram7_256x32 | 3,644 | +334.6 ps | +16.1 ps | +28.0 ps / +52.0 ps |
| Detection | `make pnr-unit UNIT=pvl_detect` | 1 x fakeram7_128x64, 1 x fakeram7_256x32, 4 x fakeram7_64x25 | 5,499 | +394.4 ps | +13.7 ps | -25.7 ps (4) / -76.6 ps (16) |
| Resampler | `make pnr-unit UNIT=pvl_resampler` | none | 2,229 | +369.9 ps | +17.1 ps | +83.2 ps / +86.3 ps |
| SCO loop | `make pnr-unit UNIT=pvl_sco` | none | 472 | +392.4 ps | +17.8 ps | +22.5 ps / -42.6 ps (3) |
| FFT | `make pnr-unit UNIT=pvl_fft` | 4 x fakeram_256x64, 10 x fakeram7_64x25 | 12,461 | +284.7 ps | +11.7 ps | -48.5 ps (102) / -150.9 ps (167) |
| Channel estimation | `make pnr-unit UNIT=pvl_chest` | 4 x fakeram7_128x64, 12 x fakeram7_256x32, 4 x fakeram_512x8 | 39,409 | +136.9 ps | +8.1 ps | -119.8 ps (114) / -167.8 ps (243) |
| Equalizer | `make pnr-unit UNIT=pvl_equalizer` | none | 11,002 | +154.8 ps | +15.5 ps | -125.1 ps (47) / -211.5 ps (234) |
| Demapper | `make pnr-unit UNIT=pvl_demapper` | 2 x fakeram7_256x32 | 5,895 | +283.9 ps | +14.3 ps | -52.9 ps (4) / -116.4 ps (41) |
| LLR output | `make pnr-unit UNIT=pvl_llr_out` | 9 x fakeram7_128x64 | 4,946 | +633.1 ps | +16.1 ps | +307.8 ps / +63.8 ps |
| Statistics and report | `make pnr-unit UNIT=pvl_stats_report` | 8 x fakeram7_256x32, 8 x fakeram_512x8 | 7,692 | +453.4 ps | +14.4 ps | +113.8 ps / +180.1 ps |
| Sequencer | `make pnr-unit UNIT=pvl_seq` | none | 1,925 | +554.4 ps | +12.8 ps | -5.2 ps (6) / +52.5 ps |
| Register file | `make pnr-unit UNIT=pvl_regs` | none | 5,378 | +479.0 ps | +14.0 ps | +236.5 ps / -23.1 ps (2) |

The full design has not been placed and routed. The synthesized netlists of
all 15 units are proved equal to their RTL (`make equiv UNIT=name`), and
their unit tests were run on the gate netlists of an earlier RTL (`make
netlist-sim UNIT=name TEST=test`), with the results and failures given in
`doc/verification.rst`.
No netlist of the full design has been proved equal to the RTL.

## Known issues

Every known issue stands in `dv/known_issues.list`, one line and a reason
each. In short: the frame-start target is missed at +/-100 ppm, where a short
frame takes its rate from its own three symbols, and the EVM target is
missed by 0.04 dB on one ACO frame. The effective SNR misstates the error of
single clipped frames by up to about 1 dB more than the model does, and
nine units still show negative slack in the per-unit figures of synthesis
before buffering, although every unit layout meets timing. Some unit tests
cannot run on the gate netlists, or fail there, for the reasons listed.
Coverage, formal proofs and the full layout have not been run, and the
equivalence checks and netlist simulations cover the 15 units one by one.
The test runner reports the listed failing tests as `KNOWN` and does not
fail on them.

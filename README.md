# Pamplona-VLC

Pamplona-VLC is a receive baseband for visible-light DCO-OFDM and ACO-OFDM.
It takes one 12-bit photodiode ADC sample per clock at 533.33 MHz, finds
frames, tracks the sampling-clock offset, equalizes 511 subcarriers and hands
signed 8-bit LLRs to an LDPC decoder over AXI4-Stream, with a per-frame report
on a second stream. It is written in Verilog-2005 for ASAP7.

```
 ADC -> afe_front -+-> sample_buffer -> led_lut -> resampler -> dc_bias -> fft -> chest -> equalizer -> demapper -> llr_out -> LLR stream
                   |                                  ^                            |                       |
                   +-> detect ------> seq ------------+----------------------------+--> sco               +--> stats_report -> report stream
 TIA gain <- afe_front (AGC)          regs (APB) configures every unit
```

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | ports, registers, frame format, streams, reset and commit rules |
| `doc/datapath.rst` | the arithmetic of every unit, to the bit |
| `doc/architecture.rst` | the design as built |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `sw/pvl_regs.h` | register header for software |
| `tools/README.rst` | which tool runs each step, and their versions |

## Checks

Run the checks that continuous integration runs with:

```
make ci
```

This runs `lint` (Verilator and slang on both builds), `test` (unit and
top-level tests), `elab` (synthesis reads each build and refuses latches,
loops, undriven and multiply driven nets) and `mutants` (deliberate one-line
faults applied to copies of the RTL). The tool commands sit in `tools/`.

## Status

This section lists only what has been run.

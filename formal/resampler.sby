[tasks]
prove

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top pvl_resampler_formal -I . pvl_mult.v pvl_farrow.v pvl_resampler.v resampler.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_farrow_coeffs.vh
rtl/pvl_mult.v
rtl/pvl_farrow.v
rtl/pvl_resampler.v
formal/resampler.sv

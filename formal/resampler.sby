[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top pvl_resampler_formal -I . pvl_resampler.v resampler.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_resampler.v
formal/resampler.sv

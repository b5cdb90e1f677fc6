[tasks]
prove

[options]
mode prove
timeout 900
depth 4

[engines]
smtbmc yices

[script]
read_slang --top pvl_resampler_formal -I . pvl_resampler.v resampler.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_resampler.v
formal/resampler.sv

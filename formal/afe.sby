[tasks]
epoch

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top pvl_afe_formal -I . pvl_mult.v pvl_ram_1p.v pvl_ram_1r1w.v pvl_afe_gain.v pvl_afe_guard.v pvl_afe_track.v pvl_afe_front.v afe.sv
prep
memory_map
opt_clean

[files]
rtl/pvl_defs.vh
rtl/pvl_mult.v
rtl/pvl_ram_1p.v
rtl/pvl_ram_1r1w.v
rtl/pvl_afe_gain.v
rtl/pvl_afe_guard.v
rtl/pvl_afe_track.v
rtl/pvl_afe_front.v
formal/afe.sv

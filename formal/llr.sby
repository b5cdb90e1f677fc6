[tasks]
hold
drop
abort_count
order

[options]
mode prove
~order: timeout 900
order: timeout 300

[engines]
abc pdr

[script]
hold: read_slang --top pvl_llr_formal -I . -D LLR_HOLD pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
drop: read_slang --top pvl_llr_formal -I . -D LLR_DROP pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
abort_count: read_slang --top pvl_llr_formal -I . -D LLR_DROP -D LLR_ABORT_COUNT pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
order: read_slang --top pvl_llr_formal -I . -D LLR_ORDER pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
prep
memory_map
opt_clean

[files]
rtl/pvl_defs.vh
rtl/pvl_ram_1p.v
rtl/pvl_ram_stream.v
rtl/pvl_llr_pack.v
rtl/pvl_llr_release.v
rtl/pvl_llr_out.v
formal/llr.sv

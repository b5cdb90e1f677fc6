[tasks]
hold
drop
abort_count
order_write
order_read

[options]
mode prove
hold: timeout 900
drop: timeout 900
abort_count: timeout 900
order_write: timeout 300
order_write: depth 3
order_read: timeout 300
order_read: depth 4

[engines]
hold: abc pdr
drop: abc pdr
abort_count: abc pdr
order_write: smtbmc yices
order_read: smtbmc yices

[script]
hold: read_slang --top pvl_llr_formal -I . -D LLR_HOLD pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
drop: read_slang --top pvl_llr_formal -I . -D LLR_DROP pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
abort_count: read_slang --top pvl_llr_formal -I . -D LLR_DROP -D LLR_ABORT_COUNT pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_release.v pvl_llr_out.v llr.sv
order_write: read_slang --top pvl_llr_formal -I . -D LLR_ORDER -D LLR_ORDER_WRITE pvl_ram_1p.v pvl_ram_stream.v pvl_llr_pack.v pvl_llr_out.v llr.sv
order_read: read_slang --top pvl_llr_formal -I . -D LLR_ORDER -D LLR_ORDER_READ pvl_ram_1p.v pvl_ram_stream.v pvl_llr_out.v llr.sv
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

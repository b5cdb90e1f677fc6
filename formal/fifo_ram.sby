[tasks]
fifo
stream
ram_1r1w
banked

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
fifo: read_slang --top pvl_fifo_formal pvl_sync_fifo.v pvl_ram_1r1w.v pvl_ram_1p.v fifo_ram.sv
stream: read_slang --top pvl_ram_stream_formal pvl_ram_stream.v pvl_ram_1p.v fifo_ram.sv
ram_1r1w: read_slang --top pvl_ram_1r1w_formal pvl_ram_1r1w.v pvl_ram_1p.v fifo_ram.sv
banked: read_slang --top pvl_ram_banked_formal pvl_ram_banked.v pvl_ram_1p.v fifo_ram.sv
prep

[files]
rtl/pvl_sync_fifo.v
rtl/pvl_ram_stream.v
rtl/pvl_ram_1r1w.v
rtl/pvl_ram_banked.v
rtl/pvl_ram_1p.v
formal/fifo_ram.sv

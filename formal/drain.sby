[tasks]
owed
pending

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
owed: read_slang --top pvl_drain_formal -I . -D DRAIN_OWED pvl_regs_counters.v pvl_regs.v pvl_seq_gap.v pvl_seq.v hdr_cut.sv drain.sv
pending: read_slang --top pvl_drain_formal -I . -D DRAIN_PENDING pvl_regs_counters.v pvl_regs.v pvl_seq_gap.v pvl_seq.v hdr_cut.sv drain.sv
prep
setundef -anyseq

[files]
rtl/pvl_defs.vh
rtl/pvl_regs_counters.v
rtl/pvl_regs.v
rtl/pvl_seq_gap.v
rtl/pvl_seq.v
formal/hdr_cut.sv
formal/drain.sv

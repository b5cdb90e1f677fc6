[tasks]
own
bound
gap

[options]
mode prove
timeout 900
bound: depth 4
gap: depth 4

[engines]
own: abc pdr
bound: smtbmc yices
gap: smtbmc yices

[script]
own: read_slang --top pvl_seq_formal -I . -D SEQ_OWN pvl_seq_gap.v pvl_seq.v seq.sv
bound: read_slang --top pvl_seq_formal -I . -D SEQ_BOUND pvl_seq_gap.v pvl_seq.v seq.sv
gap: read_slang --top pvl_seq_formal -I . -D SEQ_GAP pvl_seq_gap.v pvl_seq.v seq.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_seq_gap.v
rtl/pvl_seq.v
formal/seq.sv

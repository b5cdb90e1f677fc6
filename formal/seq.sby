[tasks]
own
bound
gap
order

[options]
mode prove
~order: timeout 900
order: timeout 300
bound: depth 4
gap: depth 4
order: depth 4

[engines]
own: abc pdr
bound: smtbmc yices
gap: smtbmc yices
order: smtbmc yices

[script]
own: read_slang --top pvl_seq_formal -I . -D SEQ_OWN pvl_seq_gap.v pvl_seq.v hdr_cut.sv seq.sv
bound: read_slang --top pvl_seq_formal -I . -D SEQ_BOUND pvl_seq_gap.v pvl_seq.v hdr_cut.sv seq.sv
gap: read_slang --top pvl_seq_formal -I . -D SEQ_GAP pvl_seq_gap.v pvl_seq.v hdr_cut.sv seq.sv
order: read_slang --top pvl_seq_formal -I . -D SEQ_ORDER pvl_seq_gap.v pvl_seq.v hdr_cut.sv seq.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_seq_gap.v
rtl/pvl_seq.v
formal/hdr_cut.sv
formal/seq.sv

[tasks]
dco
aco
epoch

[options]
mode prove
timeout 900
epoch: depth 2

[engines]
~epoch: abc pdr
epoch: smtbmc yices

[script]
dco: read_slang --top pvl_apb_formal -I . -G ACO_BUILD=0 pvl_regs_counters.v pvl_regs.v apb.sv
aco: read_slang --top pvl_apb_formal -I . -G ACO_BUILD=1 pvl_regs_counters.v pvl_regs.v apb.sv
epoch: read_slang --top pvl_apb_formal -I . -G ACO_BUILD=0 -D APB_EPOCH pvl_regs_counters.v pvl_regs.v apb.sv
prep
setundef -anyseq

[files]
rtl/pvl_defs.vh
rtl/pvl_regs_counters.v
rtl/pvl_regs.v
formal/apb.sv

[tasks]
dco
aco

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
dco: read_slang --top pvl_stats_formal -I . -G ACO_BUILD=0 pvl_stats_fadd.v pvl_stats_evm_qdb.v pvl_stats_qdb.v pvl_stats_mean.v pvl_stats_scan.v pvl_stats_report.v stats.sv
aco: read_slang --top pvl_stats_formal -I . -G ACO_BUILD=1 pvl_stats_fadd.v pvl_stats_evm_qdb.v pvl_stats_qdb.v pvl_stats_mean.v pvl_stats_scan.v pvl_stats_report.v stats.sv
prep

[files]
rtl/pvl_defs.vh
rtl/pvl_stats_fadd.v
rtl/pvl_stats_evm_qdb.v
rtl/pvl_stats_qdb.v
rtl/pvl_stats_mean.v
rtl/pvl_stats_scan.v
rtl/pvl_stats_report.v
formal/stats.sv

#!/usr/bin/env bash
# Run one simulation: sim.sh TOP SEED SOURCES...
# Sources are file lists (-f), SystemVerilog and C files, defines and plusargs.
set -euo pipefail
top=$1
seed=$2
shift 2
exec poppy sim --top "$top" --seed "$seed" -I"$(dirname "$0")/../rtl" "$@"

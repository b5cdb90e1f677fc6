#!/usr/bin/env bash
# Run one simulation: sim.sh TOP SEED SOURCES...
# Sources are file lists (-f, -F), SystemVerilog and C files, defines and plusargs.
# @random-init=MODULE:SEED starts every register of MODULE from a random value.
set -euo pipefail
top=$1
seed=$2
shift 2
args=()
for word in "$@"; do
  case "$word" in
    @random-init=*)
      spec=${word#@random-init=}
      args+=("--two-state=random:${spec##*:}" "--two-state-module=${spec%%:*}")
      ;;
    *)
      args+=("$word")
      ;;
  esac
done
exec poppy sim --timescale 1ns/1ps --top "$top" --seed "$seed" -I"$(dirname "$0")/../rtl" "${args[@]}"

#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# The argument sets the bank count (default 4, the full 2 MiB design). One
# bank keeps every port, the crossbar and the AXI master at full size and
# needs about a third of the memory.
banks="${1:-4}"
name="cl2_b${banks}"
work="build/syn/$name"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_full.mk WORK_HOME="$work"
  DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="BANKS $banks SETS 512")
mkdir -p "$work"

# SYNTHESIS
"${flow[@]}" NUM_CORES="$(nproc)" synth

# TIMING AT THE SLOW CORNER
export NETLIST="$work/results/asap7/$name/base/1_2_yosys.v"
export SDC_FILE=syn/cl2.sdc
export REPORT="$work/worst_paths.rpt"
export LIB_FILES="$("${flow[@]}" --no-print-directory print-LIB_FILES | sed 's/^LIB_FILES: //')"
rm -f "$REPORT"
sta -no_init -no_splash -exit syn/sta.tcl | tee "$work/sta.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"

#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# Placement of the build with the given bank count (default 1) up to the
# resized and detail-placed netlist, then slow-corner timing with parasitics
# estimated from the placement.
banks="${1:-1}"
mode="$([ "$banks" = 1 ] && echo flat || echo banks)"
name="cl2_b${banks}_place"
work="build/syn/$name"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_place.mk WORK_HOME="$work"
  DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="BANKS $banks SETS 512" SYNTH_MODE="$mode")
mkdir -p "$work"

"${flow[@]}" NUM_CORES="${NUM_CORES:-4}" 3_5_place_dp

# TIMING AFTER PLACEMENT
results="$work/results/asap7/$name/base"
export ODB_FILE="$results/3_5_place_dp.odb"
export SDC_FILE=syn/cl2.sdc
export REPORT="$work/place_paths.rpt"
export LIB_FILES="$("${flow[@]}" --no-print-directory print-LIB_FILES | sed 's/^LIB_FILES: //')"
export SET_RC_TCL="$FLOW_HOME/platforms/asap7/setRC.tcl"
rm -f "$REPORT"
openroad -no_init -no_splash -exit syn/place_sta.tcl | tee "$work/place_sta.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"

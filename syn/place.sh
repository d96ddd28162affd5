#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# Placement up to the resized netlist, whose nets carry the buffer trees of
# repair_design, then slow-corner timing with parasitics estimated from the
# placement. Detailed placement only legalizes, so it is left to the layout
# run.
#
# "bank" (the default) places the full-size bank netlist of make synth,
# which is synthesized here first if it is missing or out of date. A bank
# count places that build whole, with all port logic, from its own
# synthesis.
what="${1:-bank}"
if [ "$what" = bank ]; then
  name=cl2_bank_place
  bank_work=build/syn/cl2_b4_bank
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_bank.mk WORK_HOME="$bank_work" \
    DESIGN_NICKNAME=cl2_bank VERILOG_TOP_PARAMS="BANKS 4 SETS 512" SYNTH_MODE=flat \
    NUM_CORES="${NUM_CORES:-4}" synth
  netlist="$bank_work/results/asap7/cl2_bank/base/1_2_yosys.v"
  sdc=syn/cl2_unit.sdc
  settings=(UNIT=cl2_bank UNIT_PARAMS="BANKS 4 SETS 512" SYNTH_NETLIST_FILES="$netlist")
else
  name="cl2_b${what}_place"
  sdc=syn/cl2.sdc
  settings=(DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="BANKS $what SETS 512"
    SYNTH_MODE="$([ "$what" = 1 ] && echo flat || echo top)")
fi
work="build/syn/$name"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_place.mk WORK_HOME="$work" "${settings[@]}")
mkdir -p "$work"

"${flow[@]}" NUM_CORES="${NUM_CORES:-4}" 3_4_place_resized

# TIMING AFTER PLACEMENT
design=$("${flow[@]}" --no-print-directory print-DESIGN_NICKNAME | sed 's/^DESIGN_NICKNAME: //')
export ODB_FILE="$work/results/asap7/$design/base/3_4_place_resized.odb"
export SDC_FILE="$sdc"
export REPORT="$work/place_paths.rpt"
export LIB_FILES="$("${flow[@]}" --no-print-directory print-LIB_FILES | sed 's/^LIB_FILES: //')"
export SET_RC_TCL="$FLOW_HOME/platforms/asap7/setRC.tcl"
rm -f "$REPORT"
openroad -no_init -no_splash -exit syn/place_sta.tcl | tee "$work/place_sta.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"

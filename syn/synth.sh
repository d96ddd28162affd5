#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# The first argument sets the bank count (default 4, the full 2 MiB design).
# One bank keeps every port, the crossbar and the AXI master at full size
# and is synthesized as one flat module. More banks are synthesized as one
# bank on its own plus the rest with the banks as black boxes, and the two
# netlists are timed together. "units" as the second argument keeps every
# unit as a module instead, for the cell table, and "bank" synthesizes and
# times the bank alone against the unit SDC.
banks="${1:-4}"
mode="${2:-$([ "$banks" = 1 ] && echo flat || echo top)}"
name="cl2_b${banks}_${mode}"
work="build/syn/$name"
params="BANKS $banks SETS 512"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_full.mk WORK_HOME="$work"
  DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="$params" SYNTH_MODE="$mode")
mkdir -p "$work"

# SYNTHESIS
# Four parallel jobs keep ABC inside the memory of a shared machine.
netlists="$work/results/asap7/$name/base/1_2_yosys.v"
stats="$work/reports/asap7/$name/base/synth_stat.txt"
top=cl2_top
sdc=syn/cl2.sdc
if [ "$mode" = top ] || [ "$mode" = bank ]; then
  bank_work="build/syn/cl2_b${banks}_bank"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_bank.mk WORK_HOME="$bank_work" \
    DESIGN_NICKNAME=cl2_bank VERILOG_TOP_PARAMS="$params" SYNTH_MODE=flat \
    NUM_CORES="${NUM_CORES:-4}" synth
  stats="$stats $bank_work/reports/asap7/cl2_bank/base/synth_stat.txt:$banks"
fi
if [ "$mode" = bank ]; then
  stats="$bank_work/reports/asap7/cl2_bank/base/synth_stat.txt"
  netlists="$bank_work/results/asap7/cl2_bank/base/1_2_yosys.v"
  top=cl2_bank
  sdc=syn/cl2_unit.sdc
elif [ "$mode" = top ]; then
  # The black-box instances keep their parameter lists, which STA cannot
  # read, so the flow stops at the netlist and the lists are dropped.
  "${flow[@]}" NUM_CORES="${NUM_CORES:-4}" "$netlists"
  python3 syn/strip_params.py "$netlists" "${netlists%.v}_timing.v"
  netlists="${netlists%.v}_timing.v $bank_work/results/asap7/cl2_bank/base/1_2_yosys.v"
else
  "${flow[@]}" NUM_CORES="${NUM_CORES:-4}" synth
fi

# CELL COUNTS
# shellcheck disable=SC2086
python3 syn/cell_table.py $stats | tee "$work/cells.md"

# TIMING AT THE SLOW CORNER
export NETLIST="$netlists"
export TOP="$top"
export SDC_FILE="$sdc"
export REPORT="$work/worst_paths.rpt"
export LIB_FILES="$("${flow[@]}" --no-print-directory print-LIB_FILES | sed 's/^LIB_FILES: //')"
rm -f "$REPORT"
sta -no_init -no_splash -exit syn/sta.tcl | tee "$work/sta.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"

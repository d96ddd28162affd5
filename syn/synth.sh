#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# The first argument sets the bank count (default 4, the full 2 MiB design).
# One bank keeps every port, the crossbar and the AXI master at full size.
# The second sets the hierarchy kept (flat, banks or units, see
# config_full.mk). One bank is synthesized flat and more banks as one module
# per bank, and the netlist is timed whole.
banks="${1:-4}"
mode="${2:-$([ "$banks" = 1 ] && echo flat || echo banks)}"
name="cl2_b${banks}_${mode}"
work="build/syn/$name"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_full.mk WORK_HOME="$work"
  DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="BANKS $banks SETS 512" SYNTH_MODE="$mode")
mkdir -p "$work"

# SYNTHESIS
# Four parallel jobs keep ABC inside the memory of a shared machine.
"${flow[@]}" NUM_CORES="${NUM_CORES:-4}" synth

# CELL COUNTS
python3 syn/cell_table.py "$work/reports/asap7/$name/base/synth_stat.txt" | tee "$work/cells.md"

# TIMING AT THE SLOW CORNER
export NETLIST="$work/results/asap7/$name/base/1_2_yosys.v"
export SDC_FILE=syn/cl2.sdc
export REPORT="$work/worst_paths.rpt"
export LIB_FILES="$("${flow[@]}" --no-print-directory print-LIB_FILES | sed 's/^LIB_FILES: //')"
rm -f "$REPORT"
sta -no_init -no_splash -exit syn/sta.tcl | tee "$work/sta.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"

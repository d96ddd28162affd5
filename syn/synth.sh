#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# The full design is synthesized unit by unit, each distinct unit once, and
# the unit netlists are joined under a top netlist in which every unit is a
# black box. The four banks differ only in the tie-off input cfg_bank_id,
# so one bank netlist serves all of them. The first argument sets the bank
# count (default 4, the full 2 MiB design). "bank" as the second argument
# times the bank netlist alone against the unit SDC.
banks="${1:-4}"
mode="${2:-full}"
sets=512
root="build/syn/cl2_b${banks}"
port_banks=$([ "$banks" = 4 ] && echo 2 || echo 1)
ports_used=$([ "$banks" = 1 ] && echo 1 || echo 2)

# Every job is capped, so a run that outgrows its share of a shared machine
# fails instead of taking the machine down.
ulimit -v "${SYNTH_MEMORY_KB:-10485760}"

# UNITS
# Name, instance count and parameters. Both AXI masters are timed with the
# BANK_BASE 0 netlist, because the base only adds a constant to the bank
# numbers that the master stores and compares.
units=(
  "cl2_bank $banks BANKS $banks SETS $sets"
  "cl2_core_adapter 8 BANKS $banks SETS $sets"
  "cl2_xbar 1 BANKS $banks"
  "cl2_axi_master $ports_used NBANK $port_banks BANK_BASE 0"
  "cl2_regs 1 BANKS $banks SETS $sets"
  "cl2_prefetch 1 BANKS $banks SETS $sets"
  "cl2_io_port 1 BANKS $banks SETS $sets"
)
[ "$mode" = bank ] && units=("${units[0]}")

# A unit that fails is left out and the rest are still timed, with the
# failed unit as an empty black box. The target fails at the end.
mkdir -p "$root"
netlists=()
stats=()
blackboxes=()
failed=()
for entry in "${units[@]}"; do
  read -r unit count params <<<"$entry"
  work="$root/$unit"
  blackboxes+=("$unit")
  echo "$(date -u +%H:%M) synthesizing $unit ($params)"
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_unit.mk WORK_HOME="$work" \
    UNIT="$unit" UNIT_PARAMS="$params" NUM_CORES="${NUM_CORES:-4}" synth >"$work.log" 2>&1; then
    echo "synthesis of $unit failed, see $work.log" >&2
    grep -h "Peak memory" "$work"/logs/asap7/"$unit"/base/*.log 2>/dev/null | tail -1
    failed+=("$unit")
    continue
  fi
  grep -h "Peak memory" "$work/logs/asap7/$unit/base/1_2_yosys.log" | tail -1
  netlists+=("$work/results/asap7/$unit/base/1_2_yosys.v")
  stats+=("$work/reports/asap7/$unit/base/synth_stat.txt:$count")
done

top=cl2_top
sdc=syn/cl2.sdc
if [ "$mode" = bank ]; then
  top=cl2_bank
  sdc=syn/cl2_unit.sdc
else
  # TOP NETLIST
  # Black-box instances keep their parameter lists, which STA cannot read,
  # so the lists are dropped.
  name=cl2_top_glue
  work="$root/top"
  netlist="$work/results/asap7/$name/base/1_2_yosys.v"
  echo "$(date -u +%H:%M) synthesizing the top level"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_full.mk WORK_HOME="$work" \
    DESIGN_NICKNAME="$name" VERILOG_TOP_PARAMS="BANKS $banks SETS $sets" SYNTH_MODE=units \
    SYNTH_BLACKBOXES="${blackboxes[*]}" NUM_CORES="${NUM_CORES:-4}" "$netlist" >"$work.log" 2>&1 ||
    { echo "synthesis of the top level failed, see $work.log" >&2; exit 1; }
  python3 syn/strip_params.py "$netlist" "${netlist%.v}_timing.v"
  netlists=("${netlist%.v}_timing.v" "${netlists[@]}")
  stats=("$work/reports/asap7/$name/base/synth_stat.txt" "${stats[@]}")
fi

# CELL COUNTS
python3 syn/cell_table.py "${stats[@]}" | tee "$root/cells_$mode.md"

# TIMING AT THE SLOW CORNER
export NETLIST="${netlists[*]}"
export TOP="$top"
export SDC_FILE="$sdc"
export REPORT="$root/worst_paths_$mode.rpt"
export LIB_FILES="$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_full.mk --no-print-directory \
  print-LIB_FILES | sed 's/^LIB_FILES: //')"
rm -f "$REPORT"
sta -no_init -no_splash -exit syn/sta.tcl | tee "$root/sta_$mode.log"

grep -q "slack" "$REPORT" || { echo "no timing report in $REPORT" >&2; exit 1; }
echo "paths: $REPORT"
if [ ${#failed[@]} -gt 0 ]; then
  echo "not synthesized and not timed: ${failed[*]}" >&2
  exit 1
fi

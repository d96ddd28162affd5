#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# UNITS AND SIZES
# The two-bank build (BANKS 2, SETS 128) is about 628,000 cells, far past
# what routes on one machine, so it is laid out unit by unit from
# config_unit.mk and cl2_unit.sdc. Every unit but the bank keeps its
# two-bank size. The bank is cut to 32 sets, because its size comes from
# the MSHR, victim and writeback-slot storage and not from the sets.
units=(
  "cl2_regs BANKS 2 SETS 128"
  "cl2_prefetch BANKS 2 SETS 128"
  "cl2_xbar BANKS 2"
  "cl2_axi_master NBANK 1 BANK_BASE 0"
  "cl2_core_adapter BANKS 2 SETS 128"
  "cl2_io_port BANKS 2 SETS 128"
  "cl2_bank BANKS 2 SETS 32"
)

# Arguments name the units to run, all of them by default. The summary
# always covers the whole list, and a unit counts only if it passed on the
# RTL as it is now (the tree hash of rtl/), so a unit that was not run
# fails the target.
selected=("$@")
root=build/syn/pnr
rtl=$(git rev-parse --short HEAD:rtl)
[ -z "$(git status --porcelain rtl)" ] || rtl="$rtl+"
mkdir -p "$root"

run_unit() {
  local unit=$1 params=$2
  local work="$root/$unit"
  local logs="$work/logs/asap7/$unit/base"
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_unit.mk WORK_HOME="$work"
    UNIT="$unit" UNIT_PARAMS="$params" NUM_CORES="${NUM_CORES:-4}")
  local result="$work/signoff.txt"

  rm -rf "$work"
  mkdir -p "$work"
  echo "commit $(git rev-parse --short HEAD)" >"$result.new"
  echo "rtl $rtl" >>"$result.new"
  echo "params $params" >>"$result.new"

  # LAYOUT
  # The GDS merge adds nothing to the checks, so the flow stops at the
  # final report.
  if ! "${flow[@]}" "$logs/6_report.log" >"$work/flow.log" 2>&1; then
    local stage
    stage=$(ls "$logs" 2>/dev/null | sed -n 's/\.log$//p' | sort | tail -1)
    echo "error flow stopped after ${stage:-nothing}" >>"$result.new"
    mv "$result.new" "$result"
    return
  fi

  # SIGN-OFF
  local drc
  drc=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$logs/5_2_route.json" 2>/dev/null) || drc=missing
  echo "drc $drc" >>"$result.new"
  SIGNOFF_FILE="$work/signoff.part" "${flow[@]}" RUN_SCRIPT="$PWD/syn/signoff.tcl" \
    RUN_LOG_NAME_STEM=7_signoff run >"$work/signoff.log" 2>&1
  cat "$work/signoff.part" >>"$result.new" 2>/dev/null ||
    echo "error no sign-off report" >>"$result.new"
  mv "$result.new" "$result"
}

for entry in "${units[@]}"; do
  read -r unit params <<<"$entry"
  if [ ${#selected[@]} -eq 0 ] || [[ " ${selected[*]} " == *" $unit "* ]]; then
    echo "$(date -u +%H:%M) $unit ($params)"
    run_unit "$unit" "$params"
  fi
done

# SUMMARY
python3 syn/pnr_table.py "$rtl" "$root" "${units[@]}" | tee "$root/summary.md"

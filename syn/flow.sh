#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

usage="usage: syn/flow.sh synth|reset|place|pnr|signoff|size|gatesim [unit ...]"
stage="${1:?$usage}"
shift
selected=("$@")

# Every job is capped, so a run that outgrows its share of a shared machine
# fails instead of taking the machine down.
ulimit -v "${SYNTH_MEMORY_KB:-10485760}"

rtl=$(git rev-parse --short HEAD:rtl)
[ -z "$(git status --porcelain rtl)" ] || rtl="$rtl+"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config.mk NUM_CORES="${NUM_CORES:-4}" "$@"
}

wanted() {
  [ ${#selected[@]} -eq 0 ] || [[ " ${selected[*]} " == *" $1 "* ]]
}

# UNITS
# One netlist serves every instance of a unit. The banks differ only in
# their cfg_bank_id tie-off and the adapters in their core number, and both
# AXI masters use the BANK_BASE 0 netlist because the base only offsets the
# bank numbers the master stores and compares.
unit_list() {
  local banks=$1 sets=$2 has_io=$3
  local port_banks ports_used
  port_banks=$([ "$banks" = 4 ] && echo 2 || echo 1)
  ports_used=$([ "$banks" = 1 ] && echo 1 || echo 2)
  echo "cl2_bank $banks BANKS $banks SETS $sets"
  echo "cl2_core_adapter 8 BANKS $banks SETS $sets"
  echo "cl2_xbar 1 BANKS $banks"
  echo "cl2_axi_master $ports_used NBANK $port_banks BANK_BASE 0"
  echo "cl2_regs 1 BANKS $banks SETS $sets HAS_IO $has_io"
  echo "cl2_prefetch 1 BANKS $banks SETS $sets"
  [ "$has_io" = 0 ] || echo "cl2_io_port 1 BANKS $banks SETS $sets"
}

# LAYOUT LIST
# Two-bank build, each entry with the parameters its parent passes. An
# entry named LABEL=MODULE shares its module with another entry.
pnr_units=(
  "cl2_regs BANKS 2 SETS 128"
  "cl2_prefetch BANKS 2 SETS 128"
  "cl2_xbar BANKS 2"
  "cl2_axi_master NBANK 1 BANK_BASE 0"
  "cl2_core_adapter BANKS 2 SETS 128"

  # BANK
  "cl2_bank_config"
  "cl2_bank_request"
  "cl2_bank_buffer"
  "cl2_bank_collect"
  "cl2_bank_status"
  "cl2_pipe_init BANKS 2 SETS 128"
  "cl2_pipe_issue BANKS 2 SETS 128"
  "cl2_pipe_lookup BANKS 2 SETS 128 HAS_ATOMICS 1"
  "cl2_pipe_repair BANKS 2 SETS 128"
  "cl2_pipe_write BANKS 2 SETS 128"
  "cl2_pipe_outcome"
  "cl2_pipe_respond"
  "cl2_bank_rows BANKS 2 SETS 128"
  "cl2_bank_match BANKS 2 SETS 128"
  "cl2_bank_dcmd BANKS 2 SETS 128"
  "cl2_bank_decide HAS_ATOMICS 1"
  "cl2_bank_lbuf"
  "cl2_bank_mnt BANKS 2 SETS 128"
  "cl2_bank_srsp"
  "cl2_plru"
  "cl2_bank_pfuse SETS 128"
  "cl2_mshr_table BANKS 2 SETS 128 MSHRS 32"
  "cl2_mshr_join BANKS 2 SETS 128 MSHRS 32"
  "cl2_mshr_fwd BANKS 2 SETS 128 MSHRS 32"
  "cl2_mshr_ar BANKS 2 SETS 128 MSHRS 32"
  "cl2_mshr_wake BANKS 2 SETS 128 MSHRS 32"
  "cl2_snoop BANKS 2 SETS 128"
  "cl2_data_array SETS 128 HAS_ECC 1"
  "cl2_victim BANKS 2 SETS 128"
  "cl2_wbslot BANKS 2 SETS 128"
  "cl2_bank_mrg HAS_ECC 1"
  "cl2_bank_arb BANKS 2 SETS 128"
  "cl2_bank_fix BANKS 2 SETS 128"
  "cl2_bank_rsp BANKS 2 SETS 128"
  "cl2_ctrack BANKS 2 SETS 128"
  "cl2_bank_events HAS_ECC 1"
  "cl2_scrub SETS 128 INTERVAL_W 24 PASS_W 16"
  "bank_lba=cl2_ram_1r1w DEPTH 64 WIDTH 256"
  "bank_lbb=cl2_ram_1r1w DEPTH 32 WIDTH 256"

  # I/O PORT
  "cl2_io_queue"
  "cl2_io_head BANKS 2 RD_SLOT_W 5 WR_SLOT_W 3"
  "cl2_io_free BANKS 2"
  "cl2_io_rslot BANKS 2 SETS 128 SLOTS 64 BURSTS 16"
  "cl2_io_rseq BANKS 2 SLOTS 64 BURSTS 16"
  "cl2_io_rdata BANKS 2 SLOTS 64"
  "cl2_io_wctl BANKS 2 SETS 128"
  "cl2_io_collect"
  "cl2_io_wbuf SLOTS 8"
)

# SYNTHESIS OF ONE UNIT
unit_flow() {
  local label=${1%%=*}
  echo WORK_HOME="$2/$label" DESIGN_NICKNAME="$label" UNIT="${1#*=}"
}

netlist_of() { echo "$1/$2/results/asap7/$2/base/1_2_yosys.v"; }
stat_of() { echo "$1/$2/reports/asap7/$2/base/synth_stat.txt"; }

synth_unit() {
  local work=$1 name=$2 params=$3
  local label=${name%%=*}
  mkdir -p "$work"
  echo "$(date -u +%H:%M) synthesizing $name ($params)"
  # shellcheck disable=SC2046
  flow $(unit_flow "$name" "$work") UNIT_PARAMS="$params" synth >"$work/$label.log" 2>&1 ||
    { echo "synthesis of $name failed, see $work/$label.log" >&2; return 1; }
}

# Cells, flops and macros of one synthesis report, black boxes left out
stat_counts() {
  awk '/^=== design hierarchy/ { exit }
    /^=== / { module = 1; next }
    !module { next }
    / cells$/ { cells += $1; next }
    $3 ~ /^cl2_/ { cells -= $1 }
    $3 ~ /^(DFF|ASYNC_DFF|SDF|DHLx|DLLx)/ { flops += $1 }
    $3 ~ /^fake(ram|regfile)/ { macros += $1 }
    END { print cells + 0, flops + 0, macros + 0 }' "$1"
}

# Each argument is LABEL:INSTANCES:REPORT
cell_table() {
  local item label count report cells flops macros
  echo "| module | instances | cells | flops | macros |"
  echo "| --- | ---: | ---: | ---: | ---: |"
  for item in "$@"; do
    IFS=: read -r label count report <<<"$item"
    read -r cells flops macros < <(stat_counts "$report")
    printf '| `%s` | %d | %d | %d | %d |\n' "$label" "$count" \
      $((cells * count)) $((flops * count)) $((macros * count))
  done
}

# The top level keeps only its own glue, with every unit a black box. The
# parameter lists of the black-box instances are dropped, because neither
# STA nor a simulator can apply them to a netlist.
glue_of() { echo "$1/cl2_top/results/asap7/cl2_top/base/1_2_yosys_glue.v"; }

synth_glue() {
  local work=$1 params=$2
  shift 2
  local netlist
  netlist=$(netlist_of "$work" cl2_top)
  echo "$(date -u +%H:%M) synthesizing the top level ($params)"
  flow WORK_HOME="$work/cl2_top" UNIT=cl2_top UNIT_PARAMS="$params" SYNTH_BLACKBOXES="$*" \
    "$netlist" >"$work/cl2_top.log" 2>&1 ||
    { echo "synthesis of the top level failed, see $work/cl2_top.log" >&2; return 1; }
  perl -0777 -pe 's/(\n\s*cl2_\w+) #\(.*?\n\s*\) (\S+\s+\()/$1 $2/gs' "$netlist" >"$(glue_of "$work")"
}

# STATIC TIMING
# The synchronized reset is not buffered before layout, so the synchronizer
# is disabled here and its release is timed by the reset stage. Only cl2_top
# is held to the SDC's list of input to output paths, because a unit alone
# has 20% of the cycle for them.
write_sta_tcl() {
  cat >"$1" <<'EOF'
suppress_msg 1212
foreach lib $env(LIB_FILES) { read_liberty $lib }
if {[info exists env(ODB_FILE)]} {
  read_db $env(ODB_FILE)
} else {
  foreach netlist $env(NETLIST) { read_verilog $netlist }
  link_design $env(TOP)
}
read_sdc $env(SDC_FILE)
if {[info exists env(RESET_TREE)]} { reset_check }
sta::set_recovery_removal_checks_enabled 0
puts "constraints_ok [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops]"
foreach cell [get_cells -quiet u_rst_sync*] { set_disable_timing $cell }
if {[info exists env(ODB_FILE)]} {
  source $env(FLOW_HOME)/platforms/asap7/setRC.tcl
  estimate_parasitics -placement
}
report_worst_slack -max -digits 0
report_tns -digits 0
report_checks -path_delay max -group_path_count 20 -format end -digits 0
report_checks -path_delay max -fields {fanout} -digits 0

set unlisted {}
if {$env(TOP) eq "cl2_top"} {
  foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
      -path_delay max -group_path_count 100000 -endpoint_path_count 100 -unique_paths_to_endpoint] {
    set start [get_full_name [lindex [[$path_end path] pins] end]]
    set key [regsub -all {\[\d+\]} "$start [get_full_name [$path_end pin]]" {}]
    if {[lsearch -exact $cl2_feedthroughs $key] < 0} { dict set unlisted $key 1 }
  }
}
foreach key [dict keys $unlisted] { puts "error: input to output path not in the SDC list: $key" }
EOF
}

# TOOL LOG VARIABLE=VALUE ..., at the CORNER of the caller
time_unit() {
  local tool=$1 log=$2 lib_files
  shift 2
  lib_files=$(flow --no-print-directory CORNER="${CORNER:-WC}" print-LIB_FILES | sed 's/^[A-Z_]*: //')
  env "$@" SDC_FILE=syn/cl2.sdc LIB_FILES="$lib_files" \
    "$tool" -no_init -no_splash -exit "$sta_tcl" >"$log" 2>&1 || true
  grep -E "^(worst slack|tns)" "$log" | sed "s/^/${log##*/}: /"
  grep -qx "constraints_ok 1" "$log" || { echo "$log: port delays or clocks missing" >&2; return 1; }
  grep -q "^worst slack" "$log" || { echo "$log: no timing report" >&2; return 1; }
  ! grep "^error" "$log" >&2
}

run_synth() {
  local banks="${BANKS:-4}" sets="${SETS:-512}"
  local root="build/syn/cl2_b${banks}s$sets"
  local netlists=() rows=() blackboxes=() failed=() timed=() unit count params
  mkdir -p "$root"
  while read -r unit count params; do
    blackboxes+=("$unit")
    wanted "$unit" || continue
    if synth_unit "$root" "$unit" "$params"; then
      netlists+=("$(netlist_of "$root" "$unit")")
      rows+=("$unit:$count:$(stat_of "$root" "$unit")")
      timed+=("$unit")
    else
      failed+=("$unit")
    fi
  done < <(unit_list "$banks" "$sets" 1)

  # A failed unit stays an empty black box, so the rest is still timed.
  if [ ${#selected[@]} -eq 0 ]; then
    synth_glue "$root" "BANKS $banks SETS $sets" "${blackboxes[@]}"
    netlists=("$(glue_of "$root")" "${netlists[@]}")
    rows=("cl2_top:1:$(stat_of "$root" cl2_top)" "${rows[@]}")
    timed=(cl2_top)
  fi
  cell_table "${rows[@]}" | tee "$root/cells.md"

  local sta_tcl="$root/sta.tcl" top netlist status=0
  write_sta_tcl "$sta_tcl"
  for top in "${timed[@]}"; do
    netlist=$(netlist_of "$root" "$top")
    [ "$top" != cl2_top ] || netlist="${netlists[*]}"
    time_unit sta "$root/sta_$top.log" TOP="$top" NETLIST="$netlist" || status=1
  done
  [ ${#failed[@]} -eq 0 ] || { echo "not synthesized and not timed: ${failed[*]}" >&2; status=1; }
  return $status
}

# RESET RELEASE
# The glue that no layout entry holds in the two-bank build, each entry cut
# down to the input buffer that its layout puts on rst_n, and the reset tree
# of syn/cl2.sdc, timed from the synchronizer at WC and BC.
run_reset() {
  local root=build/syn/reset sta_tcl=build/syn/reset/sta.tcl CORNER status=0
  mkdir -p "$root"
  # shellcheck disable=SC2046
  synth_glue "$root" "BANKS 2 SETS 128" $(printf '%s\n' "${pnr_units[@]}" | sed 's/^[^=]*=//; s/ .*//')
  perl -0777 -pe 's{^  cl2_\w+ \\?(\S+) +\((.*?)\n  \);}{my ($inst, $body) = ($1, $2);
    $body =~ /\.rst_n\(([^()]*)\)/ ? "  BUFx2_ASAP7_75t_R \\$inst.reset_port (.A($1));" : ""}gmse' \
    "$(glue_of "$root")" >"$root/glue.v"
  write_sta_tcl "$sta_tcl"
  for CORNER in WC BC; do
    time_unit sta "$root/reset_$CORNER.log" TOP=cl2_top RESET_TREE=1 NETLIST="$root/glue.v" || status=1
  done
  return $status
}

# PLACEMENT
# The full-size bank of make synth, placed up to the resized netlist and
# timed at the slow corner with placement parasitics and an ideal clock.
run_place() {
  local root=build/syn/cl2_b4s512 unit=cl2_bank params="BANKS 4 SETS 512"
  local work=build/syn/cl2_bank_place
  local sta_tcl="$work/sta.tcl"
  synth_unit "$root" "$unit" "$params"
  local place=(WORK_HOME="$work" UNIT="$unit" UNIT_PARAMS="$params" STAGE=place
    SYNTH_NETLIST_FILES="$(netlist_of "$root" "$unit")")
  mkdir -p "$work"
  flow "${place[@]}" 3_4_place_resized

  write_sta_tcl "$sta_tcl"
  time_unit openroad "$work/place_sta.log" TOP="$unit" FLOW_HOME="$FLOW_HOME" \
    ODB_FILE="$work/results/asap7/$unit/base/3_4_place_resized.odb"
}

# LAYOUT
layout_unit() {
  local root=$1 name=$2 params=$3
  local work="$root/${name%%=*}"
  rm -rf "$work"
  mkdir -p "$work"
  printf 'commit %s\nrtl %s\nparams %s\n' "$(git rev-parse --short HEAD)" "$rtl" "$params" \
    >"$work/signoff.txt.new"

  # Repair hook of the HOLD_BOUND_UNITS in config.mk
  cat >"$work/hold_buffers.tcl" <<'EOF'
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
EOF

  # The flow stops at the final report, because the GDS merge adds nothing
  # to the checks.
  # shellcheck disable=SC2046
  flow $(unit_flow "$name" "$root") UNIT_PARAMS="$params" \
    "$work/logs/asap7/${name%%=*}/base/6_report.log" >"$work/flow.log" 2>&1 || true
  signoff_unit "$root" "$name"
}

# SIGN-OFF
# The flow's final report gives the size, the router's DRC count and the
# slew and capacitance violations. Slack is timed here per corner with
# recovery and removal on, from the SPEF of the flow's RCX extraction, and
# a missing SPEF fails the unit instead of falling back to estimates. The
# flow stops before 6_final.sdc is copied, so the fill step's SDC is read.
write_signoff_tcl() {
  cat >"$1" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
sta::set_recovery_removal_checks_enabled 1
set results [open $::env(SIGNOFF_FILE) w]
if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts $results "error no extracted parasitics"
  exit 1
}
read_spef $::env(RESULTS_DIR)/6_final.spef

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $results "unrouted_nets $unrouted"
puts $results "constraints_ok [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops]"
foreach corner $::env(CORNERS) {
  puts $results [format "setup_%s %.3f" $corner [sta::worst_slack -max -corner $corner]]
  puts $results [format "hold_%s %.3f" $corner [sta::worst_slack -min -corner $corner]]
}
close $results
EOF
}

# Taps and fillers have no timing model and are left out of the size.
flow_metrics() {
  python3 - "$1" <<'EOF'
import json, sys
route = json.load(open(f"{sys.argv[1]}/5_2_route.json"))
final = json.load(open(f"{sys.argv[1]}/6_report.json"))
get = lambda key: final.get(f"finish__design__{key}", 0)
area = get("instance__area") - get("instance__area__class:tap_cell")
print("drc", route["detailedroute__route__drc_errors"])
print("cells", get("instance__count") - get("instance__count__class:tap_cell"))
print("macros", get("instance__count__macros"))
print(f"area {area:.0f}")
print(f"utilization {100 * area / final['finish__design__core__area']:.1f}")
print("electrical", final["finish__timing__drv__max_slew"] + final["finish__timing__drv__max_cap"])
EOF
}

# Keeps the commit, rtl and params lines that the layout run wrote
signoff_unit() {
  local root=$1 name=$2
  local label=${name%%=*}
  local work="$root/$label"
  local logs="$work/logs/asap7/$label/base" result="$work/signoff.txt"
  [ -d "$work" ] || return 0
  { cat "$result" "$result.new" 2>/dev/null || true; } |
    awk '/^(commit|rtl|params) / && !seen[$1]++' >"$work/signoff.head"
  mv "$work/signoff.head" "$result.new"

  if [ ! -f "$work/results/asap7/$label/base/6_final.odb" ]; then
    local stage_done
    stage_done=$(ls "$logs" 2>/dev/null | sed -n 's/\.log$//p' | sort | tail -1)
    echo "error flow stopped after ${stage_done:-nothing}" >>"$result.new"
    mv "$result.new" "$result"
    return
  fi
  flow_metrics "$logs" >>"$result.new" || echo "error flow metrics missing" >>"$result.new"

  write_signoff_tcl "$root/signoff.tcl"
  rm -f "$work/signoff.part"
  # shellcheck disable=SC2046
  SIGNOFF_FILE="$work/signoff.part" flow $(unit_flow "$name" "$root") \
    RUN_SCRIPT="$root/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff run >"$work/signoff.log" 2>&1 || true
  cat "$work/signoff.part" >>"$result.new" 2>/dev/null || echo "error no sign-off report" >>"$result.new"
  mv "$result.new" "$result"
}

# The summary covers the whole list, so an entry that was not run fails.
summary() {
  python3 - "$rtl" "$1" "${pnr_units[@]}" <<'EOF' | tee "$1/summary.md"
import os, re, sys

rtl, root, entries = sys.argv[1], sys.argv[2], sys.argv[3:]
checks = ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]
zeros = {"drc": "DRC", "unrouted_nets": "unrouted nets", "electrical": "slew or cap violations"}
columns = ["rtl", "cells", "macros", "area", "utilization", *checks, *zeros]
print("| unit | parameters | rtl/ | cells | macros | area/um^2 | utilization/% | setup WC/ps "
      "| hold WC/ps | setup BC/ps | hold BC/ps | DRC | unrouted | slew, cap | result |")
print("| --- | --- | --- |" + " ---: |" * 11 + " --- |")

number = lambda text: float(text) if re.fullmatch(r"-?\d+(\.\d*)?", text or "") else None
passed = True
for entry in entries:
    name, _, params = entry.partition(" ")
    path = os.path.join(root, name.partition("=")[0], "signoff.txt")
    result = dict(line.rstrip("\n").partition(" ")[::2] for line in open(path)) if os.path.exists(path) else {}
    reasons = []
    if not result:
        reasons.append("stopped before sign-off" if os.path.exists(path + ".new") else "not run")
    elif "error" in result:
        reasons.append(result["error"])
    else:
        for check in checks:
            value = number(result.get(check))
            if value is None or value < 0 or result[check].startswith("-"):
                reasons.append(f"{check.replace('_', ' ')} {result.get(check, 'missing')}")
        for key, text in zeros.items():
            if number(result.get(key)) != 0:
                reasons.append(f"{text} {result.get(key, 'missing')}")
        if result.get("constraints_ok") != "1":
            reasons.append("constraints incomplete")
    if result and (result.get("rtl") != rtl or rtl.endswith("+")):
        reasons.append(f"run on RTL {result.get('rtl')}, not {rtl}")
    if result and result.get("params") != params:
        reasons.append(f"run with {result.get('params')}")
    passed = passed and not reasons
    row = [f"`{name}`", params] + [result.get(key, "") for key in columns]
    row.append("FAIL: " + ", ".join(reasons) if reasons else "pass")
    print("| " + " | ".join(row) + " |")
sys.exit(0 if passed else 1)
EOF
}

# PNR_ROOT moves the layout folders, for example to read a layout from
# another checkout. It is made absolute because the sign-off script runs in
# the flow's own folder.
pnr_root() {
  mkdir -p "${PNR_ROOT:-build/syn/pnr}"
  realpath "${PNR_ROOT:-build/syn/pnr}"
}

run_pnr() {
  local root entry name params
  root=$(pnr_root)
  for entry in "${pnr_units[@]}"; do
    read -r name params <<<"$entry"
    wanted "${name%%=*}" || continue
    if [ "$stage" = pnr ]; then
      echo "$(date -u +%H:%M) $name ($params)"
      layout_unit "$root" "$name" "$params"
    else
      signoff_unit "$root" "$name"
    fi
  done
  summary "$root"
}

# LAYOUT SIZE
run_size() {
  local root=build/syn/size limit="${PNR_CELL_LIMIT:-40000}" entry name label params
  local rows=() failed=() large=() cells
  mkdir -p "$root"
  for entry in "${pnr_units[@]}"; do
    read -r name params <<<"$entry"
    label=${name%%=*}
    wanted "$label" || continue
    if synth_unit "$root" "$name" "$params"; then
      rows+=("$label:1:$(stat_of "$root" "$label")")
      read -r cells _ < <(stat_counts "$(stat_of "$root" "$label")")
      [ "$cells" -le "$limit" ] || large+=("$label")
    else
      failed+=("$label")
    fi
  done
  [ ${#rows[@]} -eq 0 ] || cell_table "${rows[@]}" | tee "$root/cells.md"
  [ ${#large[@]} -eq 0 ] || echo "past $limit cells: ${large[*]}" >&2
  [ ${#failed[@]} -eq 0 ] || echo "not synthesized: ${failed[*]}" >&2
  [ ${#large[@]} -eq 0 ] && [ ${#failed[@]} -eq 0 ]
}

# GATE-LEVEL SIMULATION
# gate_tb.v runs on the RTL first, so a failure on the netlist alone points
# at synthesis or at X handling.
run_gatesim() {
  local banks="${BANKS:-1}" sets="${SETS:-4}" has_io="${HAS_IO:-1}"
  local root="build/syn/gatesim_b${banks}s${sets}io${has_io}"
  local netlists=() blackboxes=() unit count params
  mkdir -p "$root"

  # One AXI master netlist serves every port, which is exact only with one port.
  [ "$banks" = 1 ] || { echo "the netlist run needs a one-bank build" >&2; return 1; }

  local tb=(iverilog -g2005 -s gate_tb -P gate_tb.BANKS="$banks" -P gate_tb.SETS="$sets"
    -P gate_tb.HAS_IO="$has_io")
  # shellcheck disable=SC2046
  "${tb[@]}" -o "$root/rtl.vvp" -I rtl/include -DGATE_TB_RTL syn/gate_tb.v \
    $(grep -v '^+incdir' rtl/cl2.f)
  vvp -n "$root/rtl.vvp" | tee "$root/rtl.log"
  grep -qx "1 passed, 0 failed" "$root/rtl.log"

  while read -r unit count params; do
    synth_unit "$root" "$unit" "$params"
    netlists+=("$(netlist_of "$root" "$unit")")
    blackboxes+=("$unit")
  done < <(unit_list "$banks" "$sets" "$has_io")
  synth_glue "$root" "BANKS $banks SETS $sets HAS_IO $has_io" "${blackboxes[@]}"

  local cells="$FLOW_HOME/platforms/asap7/verilog/stdcell" macro models=()
  for macro in $(grep -ohE '^\s*fake(ram|regfile)\w+' "${netlists[@]}" | sort -u); do
    [ -f "syn/$macro.v" ] || { echo "no simulation model for $macro" >&2; return 1; }
    models+=("syn/$macro.v")
  done

  /usr/bin/time -f "compile: %e s, peak %M KB" "${tb[@]}" -o "$root/gates.vvp" syn/gate_tb.v \
    "$(glue_of "$root")" "${netlists[@]}" "${models[@]}" "$cells"/*RVT*.v "$cells/empty.v"
  /usr/bin/time -f "simulation: %e s, peak %M KB" vvp -n "$root/gates.vvp" | tee "$root/gates.log"
  grep -qx "1 passed, 0 failed" "$root/gates.log"
}

case "$stage" in
  synth) run_synth ;;
  reset) run_reset ;;
  place) run_place ;;
  pnr | signoff)
    # the whole list also times the reset net that no entry holds
    status=0
    [ ${#selected[@]} -gt 0 ] || run_reset || status=1
    run_pnr || status=1
    exit $status
    ;;
  size) run_size ;;
  gatesim) run_gatesim ;;
  *)
    echo "$usage" >&2
    exit 2
    ;;
esac

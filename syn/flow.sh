#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

usage="usage: syn/flow.sh synth|place|pnr|signoff|size|gatesim [unit ...]"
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

flow_var() {
  flow --no-print-directory "$@" | sed 's/^[A-Z_]*: //'
}

wanted() {
  [ ${#selected[@]} -eq 0 ] || [[ " ${selected[*]} " == *" $1 "* ]]
}

# UNITS
# Name, instance count and parameters of each distinct unit. The banks
# differ only in the tie-off input cfg_bank_id and the core adapters in
# their core number input, so one netlist serves every instance. Both AXI
# masters use the BANK_BASE 0 netlist, because the base only adds a
# constant to the bank numbers that the master stores and compares.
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

# Run time and peak memory of each flow step, from the flow's logs
step_times() {
  local log
  for log in "$@"; do
    [ -f "$log" ] || continue
    sed -n "s/^Elapsed time: \([^[]*\)\[.*Peak memory: \([0-9]*\)KB.*/$(basename "$log" .log): \1, peak \2 KB/p" "$log"
  done
}

# A unit is named by its module, or by LABEL=MODULE where one module
# serves two entries with different parameters. The label names the
# folders and the table row.
unit_flow() {
  local label=${1%%=*}
  echo WORK_HOME="$2/$label" DESIGN_NICKNAME="$label" UNIT="${1#*=}"
}

# One unit synthesized flat by the flow into WORK/LABEL
synth_unit() {
  local work=$1 name=$2 params=$3
  local label=${name%%=*}
  mkdir -p "$work"
  echo "$(date -u +%H:%M) synthesizing $name ($params)"
  # shellcheck disable=SC2046
  if ! flow $(unit_flow "$name" "$work") UNIT_PARAMS="$params" synth >"$work/$label.log" 2>&1; then
    echo "synthesis of $name failed, see $work/$label.log" >&2
    return 1
  fi
  step_times "$work/$label/logs/asap7/$label/base"/1_*.log
}

netlist_of() {
  echo "$1/$2/results/asap7/$2/base/1_2_yosys.v"
}

# The top level keeps only its own glue, with every unit a black box.
# Black-box instances keep their parameter lists, which neither STA nor a
# simulator can apply to a netlist, so the lists are dropped.
synth_glue() {
  local work=$1 params=$2
  shift 2
  local netlist
  netlist=$(netlist_of "$work" cl2_top)
  echo "$(date -u +%H:%M) synthesizing the top level ($params)"
  flow WORK_HOME="$work/cl2_top" UNIT=cl2_top UNIT_PARAMS="$params" SYNTH_BLACKBOXES="$*" \
    "$netlist" >"$work/cl2_top.log" 2>&1 ||
    { echo "synthesis of the top level failed, see $work/cl2_top.log" >&2; return 1; }
  step_times "$work/cl2_top/logs/asap7/cl2_top/base"/1_*.log
  python3 - "$netlist" "${netlist%.v}_glue.v" <<'EOF'
import re, sys
text = open(sys.argv[1]).read()
text = re.sub(r"(\n\s*cl2_\w+) #\(.*?\n\s*\) (\S+\s+\()", r"\1 \2", text, flags=re.S)
open(sys.argv[2], "w").write(text)
EOF
}

# TIMING REPORTS
# Written at run time into the build folder, because sta and openroad take
# their commands from a file and the sign-off step must be a file that the
# flow's run target loads. The caller has linked the design and read the
# SDC, and REPORT names the path file.
write_report_procs() {
  cat >"$1" <<'EOF'
suppress_msg 1212

# The unit of a pin is its instance path up to the first unit instance
# (u_*) below the bank, so flat and joined netlists group alike. The banks
# share one netlist, so their groups are merged.
proc unit_of {pin} {
  set name [regsub -all {\\} [get_full_name $pin] ""]
  set parts [split [regsub {^g_bank\[\d+\]} $name {g_bank[*]}] "./"]
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    lappend unit $part
    if {[string match "u_*" $part] && $part ne "u_bank"} {
      return [join $unit "."]
    }
  }
  return "(top)"
}

proc path_pins {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  return [lrange $pins [expr {[get_full_name [lindex $pins 0]] eq "clk" ? 1 : 0}] end]
}

proc depth_of {pins} {
  set depth 0
  foreach pin [lrange $pins 2 end-1] {
    if {[get_property $pin direction] eq "output"} { incr depth }
  }
  return $depth
}

# Every input but the clock and every output carries a port delay, and no
# endpoint is left without a clock. Prints 1 when that holds.
proc constraints_ok {} {
  return [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
    -unconstrained_endpoints -loops]
}

# WORST PATHS
# One path per pair of start and end buses, with its logic depth in cells.
proc report_worst_paths {count} {
  set seen {}
  set worst {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 5000 -sort_by_slack] {
    set pins [path_pins $path_end]
    set key [regsub -all {\[\d+\]} "[get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]]" {[*]}]
    if {[dict exists $seen $key]} continue
    dict set seen $key 1
    lappend worst [list [$path_end slack] [depth_of $pins] [lindex $pins 0] [lindex $pins end]]
    if {[llength $worst] == $count} break
  }

  # report_checks frees the path ends, so it runs after the search
  puts [format "%10s %6s  %-60s %s" "slack/ps" "depth" "start" "end"]
  foreach item $worst {
    lassign $item slack depth start end
    puts [format "%10.0f %6d  %-60s %s" [expr {$slack * 1e12}] $depth [get_full_name $start] \
      [get_full_name $end]]
    report_checks -path_delay max -from $start -to $end -fields {fanout} -digits 0 >> $::env(REPORT)
  }
}

# FAILING PATH GROUPS
# Failing endpoints grouped by the units of their worst path's start and
# end, each with its worst path's start, end and logic depth.
proc report_failing_groups {count} {
  set groups {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 200000 \
      -endpoint_path_count 1 -slack_max 0] {
    set pins [path_pins $path_end]
    set key "[unit_of [lindex $pins 0]] -> [unit_of [$path_end pin]]"
    set slack [expr {[$path_end slack] * 1e12}]
    set worst $slack
    set endpoints 1
    set path $path_end
    if {[dict exists $groups $key]} {
      lassign [dict get $groups $key] worst endpoints path
      incr endpoints
      if {$slack < $worst} {
        set worst $slack
        set path $path_end
      }
    }
    dict set groups $key [list $worst $endpoints $path]
  }
  set rows [lsort -real -index 1 [lmap {key value} $groups {list $key {*}$value}]]
  puts [format "%10s %9s  %s" "worst/ps" "endpoints" "start unit -> end unit"]
  foreach row [lrange $rows 0 [expr {$count - 1}]] {
    lassign $row key worst endpoints path_end
    set pins [path_pins $path_end]
    puts [format "%10.0f %9d  %s" $worst $endpoints $key]
    puts [format "%22s worst %s -> %s, depth %d" "" [get_full_name [lindex $pins 0]] \
      [get_full_name [lindex $pins end]] [depth_of $pins]]
  }
}

# PATHS FROM INPUTS TO OUTPUTS
# One line per pair of start and end buses. Returns the number of pairs
# missing from the SDC's list.
proc report_feedthroughs {allowed} {
  set found {}
  foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
      -path_delay max -group_path_count 100000 -endpoint_path_count 100 \
      -unique_paths_to_endpoint] {
    set pins [[$path_end path] pins]
    set key "[regsub -all {\[\d+\]} [get_full_name [lindex $pins end]] {}]\
      [regsub -all {\[\d+\]} [get_full_name [$path_end pin]] {}]"
    if {![dict exists $found $key] || [$path_end slack] < [dict get $found $key]} {
      dict set found $key [$path_end slack]
    }
  }
  set unlisted 0
  puts "input to output paths: [dict size $found]"
  dict for {key slack} $found {
    set listed [expr {[lsearch -exact $allowed $key] >= 0}]
    if {!$listed} { incr unlisted }
    puts [format "  %-60s %8.0f ps  %s" $key [expr {$slack * 1e12}] \
      [expr {$listed ? "listed in the SDC" : "not listed"}]]
  }
  return $unlisted
}

proc report_summary {} {
  report_worst_slack -max -digits 0
  report_tns -digits 0
  report_worst_paths 10
  report_failing_groups 12
}
EOF
}

# CELL COUNTS
# Each synth_stat.txt may be followed by ":N" when its netlist serves N
# instances and by ":LABEL" to name its row. Black boxes are counted from
# their own reports.
cell_table() {
  python3 - "$@" <<'EOF'
import re, sys
rows = {}
for argument in sys.argv[1:]:
    path, times, label = (argument.split(":") + ["", ""])[:3]
    times = int(times or 1)
    name = None
    for line in open(path):
        header = re.match(r"^=== (.+) ===", line)
        if header:
            if header.group(1) == "design hierarchy":
                break
            name = label or header.group(1).partition("$")[0]
            row = rows.setdefault(name, {"instances": 0, "cells": 0, "flops": 0, "macros": 0})
            row["instances"] += times
            continue
        total = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        cell = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
        if name is None or not (total or cell):
            continue
        if total:
            rows[name]["cells"] += int(total.group(1)) * times
        elif cell.group(2).startswith("cl2_"):
            rows[name]["cells"] -= int(cell.group(1)) * times
        elif re.match(r"^(DFF|ASYNC_DFF|SDF|DHLx|DLLx)", cell.group(2)):
            rows[name]["flops"] += int(cell.group(1)) * times
        elif re.match(r"^fake(ram|regfile)", cell.group(2)):
            rows[name]["macros"] += int(cell.group(1)) * times
print("| module | instances | cells | flops | macros |")
print("| --- | ---: | ---: | ---: | ---: |")
for name, row in sorted(rows.items(), key=lambda item: -item[1]["cells"]):
    print(f"| `{name}` | {row['instances']} | {row['cells']:,} | {row['flops']:,} | {row['macros']} |")
total = {key: sum(row[key] for row in rows.values()) for key in ("cells", "flops", "macros")}
print(f"| total | | {total['cells']:,} | {total['flops']:,} | {total['macros']} |")
EOF
}

# SYNTHESIS
# The full design is synthesized unit by unit, each distinct unit once,
# the unit netlists are joined under the top-level glue and timed at the
# slow corner. Named units are each synthesized and timed alone. BANKS
# and SETS set the geometry (default 4 and 512, the full 2 MiB design).
run_synth() {
  local banks="${BANKS:-4}" sets="${SETS:-512}"
  local root="build/syn/cl2_b${banks}s$sets"
  local netlists=() stats=() blackboxes=() failed=() timed=()
  mkdir -p "$root"
  while read -r unit count params; do
    blackboxes+=("$unit")
    wanted "$unit" || continue
    if synth_unit "$root" "$unit" "$params"; then
      netlists+=("$(netlist_of "$root" "$unit")")
      stats+=("$root/$unit/reports/asap7/$unit/base/synth_stat.txt:$count")
      timed+=("$unit")
    else
      failed+=("$unit")
    fi
  done < <(unit_list "$banks" "$sets" 1)

  # A unit that fails is left out and the rest are still timed, with the
  # failed unit as an empty black box. The target fails at the end.
  if [ ${#selected[@]} -eq 0 ]; then
    synth_glue "$root" "BANKS $banks SETS $sets" "${blackboxes[@]}"
    local glue
    glue=$(netlist_of "$root" cl2_top)
    netlists=("${glue%.v}_glue.v" "${netlists[@]}")
    stats=("$root/cl2_top/reports/asap7/cl2_top/base/synth_stat.txt" "${stats[@]}")
    timed=(cl2_top)
  fi

  cell_table "${stats[@]}" | tee "$root/cells.md"

  # TIMING AT THE SLOW CORNER
  # Resets are still unbuffered before placement, so only data pins are
  # timed here and recovery and removal checks wait for the layout. The
  # reset synchronizer drives every flop through one unbuffered net, so
  # its worst path is shown apart and then disabled.
  write_report_procs "$root/reports.tcl"
  cat >"$root/sta.tcl" <<'EOF'
source [file join [file dirname [info script]] reports.tcl]
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $env(NETLIST) {
  read_verilog $netlist
}
link_design $env(TOP)
read_sdc $env(SDC_FILE)
sta::set_recovery_removal_checks_enabled 0
puts "constraints_ok [constraints_ok]"

set reset_cells [get_cells -quiet u_rst_sync*]
if {[llength $reset_cells] > 0} {
  puts "reset synchronizer paths (unbuffered):"
  report_checks -path_delay max -from $reset_cells -format summary
  set_disable_timing $reset_cells
}
report_summary

# Only the whole design is held to the SDC's feed-through list. A unit's
# are shown, timed in the 20% of the cycle that the port budget leaves.
if {[report_feedthroughs $cl2_feedthroughs] > 0 && $env(TOP) eq "cl2_top"} {
  puts "error: input to output paths missing from the SDC list"
}
EOF
  local lib_files top status=0
  lib_files=$(flow_var print-LIB_FILES)
  for top in "${timed[@]}"; do
    local report="$root/paths_$top.rpt" log="$root/sta_$top.log"
    rm -f "$report"
    if [ "$top" = cl2_top ]; then
      NETLIST="${netlists[*]}"
    else
      NETLIST=$(netlist_of "$root" "$top")
    fi
    NETLIST="$NETLIST" TOP="$top" SDC_FILE=syn/cl2.sdc REPORT="$report" LIB_FILES="$lib_files" \
      sta -no_init -no_splash -exit "$root/sta.tcl" | tee "$log"
    grep -qx "constraints_ok 1" "$log" || { echo "$top: port delays or clocks missing" >&2; status=1; }
    ! grep -q "^error" "$log" || status=1
    grep -q "slack" "$report" || { echo "$top: no timing report in $report" >&2; status=1; }
    echo "paths: $report"
  done
  if [ ${#failed[@]} -gt 0 ]; then
    echo "not synthesized and not timed: ${failed[*]}" >&2
    status=1
  fi
  return $status
}

# PLACEMENT
# The full-size bank netlist of make synth (synthesized here first if it
# is missing or out of date), placed up to the resized netlist, whose nets
# carry the buffer trees of repair_design, then timed at the slow corner
# with parasitics estimated from the placement and an ideal clock.
# Detailed placement only legalizes, so it is left to the layout run.
run_place() {
  local root=build/syn/cl2_b4s512 unit=cl2_bank params="BANKS 4 SETS 512"
  local work=build/syn/cl2_bank_place
  synth_unit "$root" "$unit" "$params"
  local place=(WORK_HOME="$work" UNIT="$unit" UNIT_PARAMS="$params" STAGE=place
    SYNTH_NETLIST_FILES="$(netlist_of "$root" "$unit")")
  mkdir -p "$work"
  flow "${place[@]}" 3_4_place_resized

  write_report_procs "$work/reports.tcl"
  cat >"$work/place_sta.tcl" <<'EOF'
source [file join [file dirname [info script]] reports.tcl]
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_db $env(ODB_FILE)
read_sdc $env(SDC_FILE)
source $env(FLOW_HOME)/platforms/asap7/setRC.tcl
puts "constraints_ok [constraints_ok]"
estimate_parasitics -placement
report_summary
EOF
  local log="$work/place_sta.log" report="$work/place_paths.rpt"
  rm -f "$report"
  ODB_FILE="$work/results/asap7/$unit/base/3_4_place_resized.odb" SDC_FILE=syn/cl2.sdc \
    REPORT="$report" LIB_FILES="$(flow_var "${place[@]}" print-LIB_FILES)" \
    openroad -no_init -no_splash -exit "$work/place_sta.tcl" | tee "$log"
  grep -qx "constraints_ok 1" "$log" || { echo "port delays or clocks missing" >&2; return 1; }
  grep -q "slack" "$report" || { echo "no timing report in $report" >&2; return 1; }
  echo "paths: $report"
}

# LAYOUT
# The two-bank build (BANKS 2, SETS 128) is about 628,000 cells, far past
# what routes on one machine, so it is laid out unit by unit, each entry
# with the parameters its parent passes in that build. An entry should
# stay under about 40,000 cells, which the size stage checks. The bank and
# the I/O port are laid out by their sub-units, and so are the bank's
# pipeline (40,310 cells whole), MSHR file (57,694) and the I/O port's
# write half (45,165). The line buffers u_lbb_lo and u_lbb_hi share the
# bank_lbb entry, the address queues u_ar_queue and u_aw_queue share
# io_addr_queue, and the write slot buffers of the two banks share
# cl2_io_wbuf.
#
# The logic that a split parent holds between its sub-units is not laid
# out:
#   cl2_bank: configuration registers, request opcode mapping and AMO
#     checks, line-buffer port selection and read registers, error and
#     event selection, the scrubber's share of the maintenance port and
#     the maintenance status
#   cl2_bank_pipe: the P0 to P4 stage registers, tag initialization, lines
#     waiting for a directory repair, row write data and the outcomes sent
#     to the other bank units
#   cl2_mshr: entry state and its update, free-entry choice, requester
#     kinds, retirement and the work offered to the arbiter
#   cl2_io_port: queue control, per-bank request heads and response slot
#     counters
#
# cl2_io_rd is laid out with 16 read bursts instead of the 64 the I/O port
# gives it, because every burst looks up its head slot in parallel and the
# full size did not finish synthesis in 37 minutes. cl2_io_wr holds only
# the wires between its control cl2_io_wctl (6,280 cells) and one slot
# buffer cl2_io_wbuf per bank (21,247 cells for the 8 slots of a bank).
# A single buffer for all 16 slots was 43,362 cells.
pnr_units=(
  "cl2_regs BANKS 2 SETS 128"
  "cl2_prefetch BANKS 2 SETS 128"
  "cl2_xbar BANKS 2"
  "cl2_axi_master NBANK 1 BANK_BASE 0"
  "cl2_core_adapter BANKS 2 SETS 128"

  # BANK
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
  # The write half is laid out as its control and its two slot buffers.
  "cl2_io_rd BANKS 2 SETS 128 SLOTS 64 BURSTS 16"
  "cl2_io_wctl BANKS 2 SETS 128"
  "cl2_io_wbuf SLOTS 8"
  "io_addr_queue=cl2_fifo DEPTH 2 WIDTH 63"
  "io_w_queue=cl2_fifo DEPTH 2 WIDTH 288"
)

layout_unit() {
  local root=$1 name=$2 params=$3
  local label=${name%%=*}
  local work="$root/$label"
  rm -rf "$work"
  mkdir -p "$work"
  {
    echo "commit $(git rev-parse --short HEAD)"
    echo "rtl $rtl"
    echo "params $params"
  } >"$work/signoff.txt.new"

  # Hook of the units that config.mk lets add more hold buffers
  cat >"$work/hold_buffers.tcl" <<'EOF'
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
EOF

  # The GDS merge adds nothing to the checks, so the flow stops at the
  # final report.
  # shellcheck disable=SC2046
  flow $(unit_flow "$name" "$root") UNIT_PARAMS="$params" \
    "$work/logs/asap7/$label/base/6_report.log" >"$work/flow.log" 2>&1 || true
  step_times "$work/logs/asap7/$label/base"/[1-6]_*.log
  signoff_unit "$root" "$name"
}

# SIGN-OFF
# Read from a finished layout folder, keeping the commit, rtl and params
# lines that the layout run wrote. The final report extracts the routed
# nets with the platform's RCX rules, and a missing SPEF fails the unit
# rather than falling back to estimates.
write_signoff_tcl() {
  cat >"$1" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] reports.tcl]
# The flow stops before 6_final.sdc is copied, so the SDC of the fill
# step is read. Both are copies of the routed design's SDC.
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
sta::set_recovery_removal_checks_enabled 1
set results [open $::env(SIGNOFF_FILE) w]
proc result {key value} {
  puts $::results "$key $value"
  puts [format "%-16s %s" $key $value]
}

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  result error "no extracted parasitics"
  close $results
  exit 1
}
read_spef $spef

# CELLS AND AREA
# Taps and fillers have no timing model and are left out, as in the
# final netlist.
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} continue
  incr cells
  if {[$master isBlock]} { incr macros }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
result cells $cells
result macros $macros
result area [format "%.0f" [expr {$area / $dbu / $dbu}]]
result utilization [format "%.1f" [expr {100.0 * $area / ([$core dx] * double([$core dy]))}]]

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
result unrouted_nets $unrouted

# ELECTRICAL RULES
# Slew and capacitance limits of the library, on the extracted nets. The
# platform sets no fanout limit, and the fanout count crashes without one.
result electrical [expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count]}]

# CONSTRAINTS AND SLACK
result constraints_ok [constraints_ok]
foreach corner $::env(CORNERS) {
  result setup_$corner [format "%.3f" [sta::worst_slack -max -corner $corner]]
  result hold_$corner [format "%.3f" [sta::worst_slack -min -corner $corner]]
}
report_checks -path_delay max -group_path_count 5 -format end -digits 1
report_checks -path_delay min -group_path_count 5 -format end -digits 1
close $results
EOF
}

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
  python3 -c 'import json, sys; print("drc", json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$logs/5_2_route.json" >>"$result.new" 2>/dev/null || echo "drc missing" >>"$result.new"

  write_report_procs "$root/reports.tcl"
  write_signoff_tcl "$root/signoff.tcl"
  rm -f "$work/signoff.part"
  # shellcheck disable=SC2046
  SIGNOFF_FILE="$work/signoff.part" flow $(unit_flow "$name" "$root") \
    RUN_SCRIPT="$root/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff run >"$work/signoff.log" 2>&1 || true
  cat "$work/signoff.part" >>"$result.new" 2>/dev/null ||
    echo "error no sign-off report" >>"$result.new"
  mv "$result.new" "$result"
}

# A unit passes only with every net routed, no router DRC violation, no
# negative setup or hold slack at either corner and complete constraints,
# on the RTL as it is now (the tree hash of rtl/). The summary always
# covers the whole list, so a unit that was not run fails the target.
summary() {
  python3 - "$rtl" "$1" "${pnr_units[@]}" <<'EOF' | tee "$1/summary.md"
import math, os, sys

def number(text):
    try:
        return float(text)
    except (TypeError, ValueError):
        return math.nan

rtl, root, entries = sys.argv[1], sys.argv[2], sys.argv[3:]
corners = ("WC", "BC")
checks = [f"{check}_{corner}" for corner in corners for check in ("setup", "hold")]
sizes = ["cells", "macros", "area", "utilization"]
print("| unit | parameters | rtl/ | cells | macros | area/um^2 | utilization/% | "
      + " | ".join(f"{c.replace('_', ' ')}/ps" for c in checks) + " | DRC | unrouted | slew, cap | result |")
print("| --- | --- | --- |" + " ---: |" * (len(sizes) + len(checks) + 3) + " --- |")
passed = True
for entry in entries:
    name, _, params = entry.partition(" ")
    label = name.partition("=")[0]
    path = os.path.join(root, label, "signoff.txt")
    result = {}
    if os.path.exists(path):
        for line in open(path):
            key, _, value = line.rstrip("\n").partition(" ")
            result[key] = value
    reasons = []
    if not result:
        reasons.append("stopped before sign-off" if os.path.exists(path + ".new") else "not run")
    else:
        if "error" in result:
            reasons.append(result["error"])
        if result.get("rtl") != rtl or rtl.endswith("+"):
            reasons.append(f"run on RTL {result.get('rtl')}, not {rtl}")
        if result.get("params") != params:
            reasons.append(f"run with {result.get('params')}")
        if "error" not in result:
            for check in checks:
                if not number(result.get(check)) >= 0 or result.get(check, "").startswith("-"):
                    reasons.append(f"{check.replace('_', ' ')} {result.get(check, 'missing')}")
            if number(result.get("drc")) != 0:
                reasons.append(f"DRC {result.get('drc', 'missing')}")
            if number(result.get("unrouted_nets")) != 0:
                reasons.append(f"unrouted nets {result.get('unrouted_nets', 'missing')}")
            if number(result.get("electrical")) != 0:
                reasons.append(f"slew or cap violations {result.get('electrical', 'missing')}")
            if result.get("constraints_ok") != "1":
                reasons.append("constraints incomplete")
    passed = passed and not reasons
    row = [f"`{name}`", params, result.get("rtl", "")]
    row += [result.get(key, "") for key in sizes + checks + ["drc", "unrouted_nets", "electrical"]]
    row.append("pass" if not reasons else "FAIL: " + ", ".join(reasons))
    print("| " + " | ".join(row) + " |")
sys.exit(0 if passed else 1)
EOF
}

# PNR_ROOT moves the layout folders, for instance to read a layout that
# ran in another checkout. The path is made absolute because the sign-off
# script runs from the flow's own folder.
pnr_root() {
  mkdir -p "${PNR_ROOT:-build/syn/pnr}"
  realpath "${PNR_ROOT:-build/syn/pnr}"
}

run_pnr() {
  local root entry name params
  root=$(pnr_root)
  for entry in "${pnr_units[@]}"; do
    read -r name params <<<"$entry"
    if wanted "${name%%=*}"; then
      echo "$(date -u +%H:%M) $name ($params)"
      layout_unit "$root" "$name" "$params"
    fi
  done
  summary "$root"
}

# The sign-off read alone, on layouts that are already finished
run_signoff() {
  local root entry name params
  root=$(pnr_root)
  for entry in "${pnr_units[@]}"; do
    read -r name params <<<"$entry"
    if wanted "${name%%=*}"; then
      signoff_unit "$root" "$name"
    fi
  done
  summary "$root"
}

# LAYOUT SIZE
# Every entry of the layout list synthesized at its layout parameters and
# counted, so an entry that has grown past what one machine routes is seen
# before a layout run is spent on it.
run_size() {
  local root=build/syn/size limit="${PNR_CELL_LIMIT:-40000}" entry name label params
  local stats=() failed=()
  mkdir -p "$root"
  rm -f "$root/cells.md"
  for entry in "${pnr_units[@]}"; do
    read -r name params <<<"$entry"
    label=${name%%=*}
    wanted "$label" || continue
    if synth_unit "$root" "$name" "$params"; then
      stats+=("$root/$label/reports/asap7/$label/base/synth_stat.txt:1:$label")
    else
      failed+=("$label")
    fi
  done
  [ ${#stats[@]} -eq 0 ] || cell_table "${stats[@]}" | tee "$root/cells.md"
  local large
  large=$(awk -F'|' -v limit="$limit" '$2 ~ /`/ { cells = $4; gsub(/[ ,]/, "", cells); if (cells + 0 > limit) print $2 }' \
    "$root/cells.md" 2>/dev/null | tr -d ' `' | xargs)
  if [ -n "$large" ]; then
    echo "past $limit cells: $large" >&2
  fi
  if [ ${#failed[@]} -gt 0 ]; then
    echo "not synthesized: ${failed[*]}" >&2
  fi
  [ -z "$large" ] && [ ${#failed[@]} -eq 0 ]
}

# GATE-LEVEL SIMULATION
# The one-bank, four-set build from the flow's ASAP7 netlists: each unit
# synthesized on its own, joined under the top-level glue and simulated in
# Icarus with the platform's cell models and the macro models beside this
# script. gate_tb.v runs on the RTL first, so a failure on the netlist
# alone points at synthesis or at X handling. HAS_IO=0 builds the I/O port
# out.
run_gatesim() {
  local banks="${BANKS:-1}" sets="${SETS:-4}" has_io="${HAS_IO:-1}"
  local root="build/syn/gatesim_b${banks}s${sets}io${has_io}"
  local netlists=() blackboxes=() unit count params
  mkdir -p "$root"

  # One AXI master netlist (BANK_BASE 0) serves every port, which is exact
  # only for a build with one port.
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
  local glue
  glue=$(netlist_of "$root" cl2_top)

  # Every macro in the netlists needs its model here.
  local cells="$FLOW_HOME/platforms/asap7/verilog/stdcell" macro models=()
  for macro in $(grep -ohE '^\s*fake(ram|regfile)\w+' "${netlists[@]}" | sort -u); do
    [ -f "syn/$macro.v" ] || { echo "no simulation model for $macro" >&2; return 1; }
    models+=("syn/$macro.v")
  done
  echo "macros: ${models[*]:-none}"

  /usr/bin/time -f "compile: %e s, peak %M KB" "${tb[@]}" -o "$root/gates.vvp" syn/gate_tb.v \
    "${glue%.v}_glue.v" "${netlists[@]}" "${models[@]}" "$cells"/*RVT*.v "$cells/empty.v"
  /usr/bin/time -f "simulation: %e s, peak %M KB" vvp -n "$root/gates.vvp" | tee "$root/gates.log"
  grep -qx "1 passed, 0 failed" "$root/gates.log"
}

case "$stage" in
  synth) run_synth ;;
  place) run_place ;;
  pnr) run_pnr ;;
  signoff) run_signoff ;;
  size) run_size ;;
  gatesim) run_gatesim ;;
  *)
    echo "$usage" >&2
    exit 2
    ;;
esac

#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

# A one-bank build at 4 sets is synthesized to Yosys generic gates and
# gate_tb.v runs on it in Icarus. The same testbench runs on the RTL first,
# so a failure on the netlist alone points at synthesis or at X handling.
# HAS_IO=0 builds the I/O port out.
banks="${BANKS:-1}"
sets="${SETS:-4}"
has_io="${HAS_IO:-1}"
work="build/syn/gatesim_b${banks}s${sets}io${has_io}"
rtl_files=$(grep -v '^+incdir' rtl/cl2.f)
port_banks=$([ "$banks" = 4 ] && echo 2 || echo 1)
ports_used=$([ "$banks" = 1 ] && echo 1 || echo 2)
mkdir -p "$work"

# One AXI master netlist (BANK_BASE 0) serves every port, which is exact
# only for a build with one port.
[ "$ports_used" = 1 ] || { echo "the netlist run needs a one-bank build" >&2; exit 1; }

# The flat build of the whole design went past 19 GB in Yosys, so each
# unit is synthesized on its own and every job is capped.
ulimit -v "${SYNTH_MEMORY_KB:-10485760}"

# RTL
# shellcheck disable=SC2086
iverilog -g2005 -o "$work/rtl.vvp" -I rtl/include -s gate_tb -DGATE_TB_RTL \
  -P gate_tb.BANKS="$banks" -P gate_tb.SETS="$sets" -P gate_tb.HAS_IO="$has_io" \
  syn/gate_tb.v $rtl_files
vvp -n "$work/rtl.vvp" | tee "$work/rtl.log"
grep -qx "1 passed, 0 failed" "$work/rtl.log"

# SYNTHESIS
# Arrays stay Yosys memory cells, written out as behavioural arrays with
# unknown contents, as the macros are in the layout flow. ABC is left out
# to keep the runs short. Initial values are dropped, as in the layout
# flow, so every flop starts unknown.
generic() {
  echo "setattr -unset init;
    synth -top $1 -flatten -noabc -run begin:fine;
    opt -fast;
    techmap;
    opt -fast;
    opt_clean -purge"
}

units=(
  "cl2_bank BANKS=$banks SETS=$sets"
  "cl2_core_adapter BANKS=$banks SETS=$sets"
  "cl2_xbar BANKS=$banks"
  "cl2_axi_master NBANK=$port_banks BANK_BASE=0"
  "cl2_regs BANKS=$banks SETS=$sets HAS_IO=$has_io"
  "cl2_prefetch BANKS=$banks SETS=$sets"
)
[ "$has_io" = 0 ] || units+=("cl2_io_port BANKS=$banks SETS=$sets")

netlists=()
blackboxes=()
for entry in "${units[@]}"; do
  read -r unit params <<<"$entry"
  overrides=()
  for param in $params; do
    overrides+=(-G "$param")
  done
  echo "$(date -u +%H:%M) synthesizing $unit ($params)"
  /usr/bin/time -f "$unit: %e s, peak %M KB" yosys -q -q -l "$work/$unit.log" -p "
    read_slang -D SYNTHESIS -Irtl/include -f rtl/cl2.f --top $unit ${overrides[*]};
    $(generic "$unit");
    tee -q -o $work/$unit.stat stat;
    write_verilog -noattr $work/$unit.v
  "
  grep -E '^ +[0-9]+ +cells$' "$work/$unit.stat" | tail -1
  netlists+=("$work/$unit.v")
  blackboxes+=(--blackboxed-module "$unit")
done

# The top level keeps only its own glue, and the units' parameter lists are
# dropped because every unit netlist is built for this one build.
yosys -q -q -l "$work/cl2_top.log" -p "
  read_slang -D SYNTHESIS -Irtl/include -f rtl/cl2.f --top cl2_top --keep-hierarchy \
    ${blackboxes[*]} -G BANKS=$banks -G SETS=$sets -G HAS_IO=$has_io;
  $(generic cl2_top);
  write_verilog -noattr $work/cl2_top_glue.v
"
python3 syn/strip_params.py "$work/cl2_top_glue.v" "$work/cl2_top.v"

# NETLIST
iverilog -g2005 -o "$work/gates.vvp" -s gate_tb -P gate_tb.BANKS="$banks" \
  -P gate_tb.SETS="$sets" -P gate_tb.HAS_IO="$has_io" \
  syn/gate_tb.v "$work/cl2_top.v" "${netlists[@]}"
vvp -n "$work/gates.vvp" | tee "$work/gates.log"
grep -qx "1 passed, 0 failed" "$work/gates.log"

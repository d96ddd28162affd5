#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

# A one-bank build at 4 sets is synthesized to Yosys generic gates and
# gate_tb.v runs on it in Icarus. The same testbench runs on the RTL first,
# so a failure on the netlist alone points at synthesis or at X handling.
banks="${BANKS:-1}"
sets="${SETS:-4}"
work="build/syn/gatesim_b${banks}s${sets}"
netlist="$work/cl2_top_gates.v"
rtl_files=$(grep -v '^+incdir' rtl/cl2.f)
mkdir -p "$work"

# RTL
# shellcheck disable=SC2086
iverilog -g2005 -o "$work/rtl.vvp" -I rtl/include -s gate_tb -DGATE_TB_RTL \
  -P gate_tb.BANKS="$banks" -P gate_tb.SETS="$sets" syn/gate_tb.v $rtl_files
vvp -n "$work/rtl.vvp" | tee "$work/rtl.log"
grep -qx "1 passed, 0 failed" "$work/rtl.log"

# SYNTHESIS
# Arrays stay Yosys memory cells, written out as behavioural arrays with
# unknown contents, as the macros are in the layout flow. Mapped to flops,
# the flat build ran out of memory at 13.6 GB on a shared 24 GiB machine.
# Black-box RAM wrappers are no way out, because Yosys gives every
# instance the ports of one parameter set and cuts wider addresses. ABC is
# left out to keep the run short. Initial values are dropped, as in the
# layout flow, so every flop starts unknown.
#
# This run still needs more than 19 GB in the optimization after techmap
# (stopped there on a shared 24 GiB machine), so it needs a machine to
# itself or a leaner build.
yosys -q -l "$work/yosys.log" -p "
  read_slang -Irtl/include -f rtl/cl2.f --top cl2_top -G BANKS=$banks -G SETS=$sets;
  hierarchy -check -top cl2_top;
  setattr -unset init;
  synth -flatten -noabc -top cl2_top -run begin:fine;
  opt -fast -full;
  opt -full;
  techmap;
  opt -fast;
  opt_clean -purge;
  tee -o $work/stat.txt stat;
  write_verilog -noattr $netlist
"
grep -E '^ +[0-9]+ +cells$' "$work/stat.txt" | tail -1

# NETLIST
iverilog -g2005 -o "$work/gates.vvp" -s gate_tb -P gate_tb.BANKS="$banks" \
  -P gate_tb.SETS="$sets" syn/gate_tb.v "$netlist"
vvp -n "$work/gates.vvp" | tee "$work/gates.log"
grep -qx "1 passed, 0 failed" "$work/gates.log"

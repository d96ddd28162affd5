#!/usr/bin/env bash
# Reads the whole design with Yosys and fails on latches, combinational
# loops, undriven or multiply driven nets.
set -euo pipefail
params="$1"
mkdir -p build/elab
log=build/elab/elab_$(echo "$params" | md5sum | cut -c1-8).log

yosys -q -l "$log" -p "
  read_slang -Irtl/include -f rtl/cl2.f --top cl2_top $params;
  hierarchy -check -top cl2_top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert -noinit -nolatches;
  stat
" >/dev/null

echo "elab clean: cl2_top $params (log $log)"

#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow scripts}"

# The default target runs the whole flow. A stage name (synth, floorplan,
# place, cts, route) stops there.
target="${1:-finish}"
work=build/syn/pnr
mkdir -p "$work"

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config_pnr.mk WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" "$target"
[ "$target" = finish ] || exit 0

# SIGN-OFF
# Every setup and hold slack metric of the finished design (all corners) must
# be non-negative and the router must report no DRC violation.
python3 - "$work/logs/asap7/cl2_pnr/base" <<'PY'
import json, sys
logs = sys.argv[1]
finish = json.load(open(f"{logs}/6_report.json"))
route = json.load(open(f"{logs}/5_2_route.json"))
slacks = {k: v for k, v in finish.items() if "timing__setup__ws" in k or "timing__hold__ws" in k}
drc = {k: v for k, v in route.items() if k.endswith("drc_errors")}
for name, value in sorted({**slacks, **drc}.items()):
    print(f"{name:50} {value}")
bad = not slacks or not drc or any(v < 0 for v in slacks.values()) or any(v != 0 for v in drc.values())
sys.exit("sign-off failed" if bad else 0)
PY

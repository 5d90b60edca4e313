#!/usr/bin/env bash
# Layout of one slice per build with the OpenROAD flow
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)
designs=${*:-slice_small slice_layout}
out_root=$(realpath -m "${OUT:-build}/pnr")
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Leave half the machine to other work
export NUM_CORES=${NUM_CORES:-4}

# Place the whole slice unless UNITS names the units to place one by one
units=${UNITS:-shn_slice}

for design in $designs; do
  for unit in $units; do
    config=$root/syn/$design/config.mk
    work=$out_root/$design/$unit
    mkdir -p "$work"
    echo "pnr: $design, top $unit, in $work"

    status=0
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
      FLOW_HOME="$FLOW_HOME" SHN_UNIT="$unit" >"$work/flow.log" 2>&1 || status=$?
    if [ $status -ne 0 ]; then
      echo "pnr: $design $unit stopped, last lines of $work/flow.log:"
      tail -15 "$work/flow.log"
    fi

    # Report what the flow reached from its metrics
    python3 - "$work" <<'PY'
import glob, json, sys
keys = ("stdcell__count", "instance__count__macros", "route__drc_errors",
        "timing__setup__ws", "timing__hold__ws", "route__net__unrouted")
steps = sorted(glob.glob(sys.argv[1] + "/logs/asap7/*/base/*.json"))
for path in steps:
    with open(path) as handle:
        metrics = json.load(handle)
    found = {k: v for k, v in metrics.items() if k.endswith(keys)}
    step = path.rsplit("/", 1)[1][:-5]
    for key, value in sorted(found.items()):
        print(f"pnr: {step:>20} {key} {value}")
PY
    [ $status -eq 0 ] || exit $status
  done
done

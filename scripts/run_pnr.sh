#!/usr/bin/env bash
# Layout of one slice per build with the OpenROAD flow
set -euo pipefail

cd "$(dirname "$0")/.."
root=$(pwd)
designs=${*:-${DESIGNS:-slice_small slice_layout}}
out_root=$(realpath -m "${OUT:-build}/pnr")
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Leave half the machine to other work
export NUM_CORES=${NUM_CORES:-4}
# PNR_STOP=place ends the flow after detailed placement, for a placement
# turn; the report then fails at the first stage that did not run.
stop=${PNR_STOP:-}
# UNIT_JOBS places that many units of a listed design at once, each with
# NUM_CORES threads. A whole slice always runs alone.
unit_jobs=${UNIT_JOBS:-1}

# Run the flow on one top, time it and report it
place() {
  local design=$1 unit=$2
  local config=$root/syn/$design/config.mk
  local work=$out_root/$design/$unit
  mkdir -p "$work"
  echo "pnr: $design, top $unit, in $work"

  local status=0
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
    FLOW_HOME="$FLOW_HOME" SHN_UNIT="$unit")
  "${flow[@]}" $stop >"$work/flow.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    echo "pnr: $design $unit stopped, last lines of $work/flow.log:"
    tail -15 "$work/flow.log"
  fi

  # Time the finished layout at every corner. The old corner report goes
  # first, because the flow's run target hides a failed script.
  rm -f "$work"/reports/asap7/*/base/6_corners.rpt
  if [ $status -eq 0 ] && [ -n "$stop" ]; then
    echo "pnr: $design $unit stopped after $stop as asked"
    status=1
  elif [ $status -eq 0 ]; then
    echo "pnr: timing $unit at every corner"
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" RUN_LOG_NAME_STEM=6_corners \
      >"$work/corners.log" 2>&1 || status=$?
  fi

  # Report what the run reached, failing on anything it cannot read
  python3 "$root/scripts/pnr_report.py" "$work" || status=1
  return $status
}

failed=()
pids=()
names=()
for design in $designs; do
  # Place the units of the design's list one by one, or else the whole slice.
  # UNITS picks units of a listed design only, so that a design placed whole
  # never runs with a unit as its top.
  if [ ! -f "$root/syn/$design/units.txt" ]; then
    units=shn_slice
  elif [ -n "${UNITS:-}" ]; then
    units=$UNITS
  else
    units=$(cat "$root/syn/$design/units.txt")
  fi

  for unit in $units; do
    # Let the units already started end first, so that a whole slice runs alone
    if [ "$unit" = shn_slice ]; then
      while [ -n "$(jobs -rp)" ]; do
        wait -n || true
      done
    fi

    if [ "$unit_jobs" -le 1 ] || [ "$unit" = shn_slice ]; then
      place "$design" "$unit" || failed+=("$design/$unit")
      continue
    fi

    # Start the next unit when a place is free, naming it on every line
    while [ "$(jobs -rp | wc -l)" -ge "$unit_jobs" ]; do
      wait -n || true
    done
    (place "$design" "$unit" 2>&1 | sed -u "s|^|$unit: |") &
    pids+=($!)
    names+=("$design/$unit")
  done
done

# Collect the units placed side by side
for index in "${!pids[@]}"; do
  wait "${pids[$index]}" || failed+=("${names[$index]}")
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "pnr: FAIL ${failed[*]}"
  exit 1
fi
echo "pnr: every layout passed"

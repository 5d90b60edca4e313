#!/usr/bin/env bash
# Full-size synthesis and timing in ASAP7
set -euo pipefail

cd "$(dirname "$0")/.."
builds=${*:-${BUILD:-small large}}
out_root=${OUT:-build}/synth
top=${SYNTH_TOP:-shn_top}
export SYNTH_TOP=$top
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# Read the slow-corner libraries as the flow lists them. ABC crashed in its
# mapping step on decompressed copies read in directory order.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
export SYNTH_STD_LIBS="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
export SYNTH_MACRO_LIBS=$(ls "$lib_dir"/fakeram7_{64x256,256x256,2048x39}.lib \
  "$lib_dir"/fakeregfile_{32x46,64x64,128x64}.lib)

for build in $builds; do
  # A unit synthesized alone gets its own folder
  out=$out_root/$build
  [ "$top" = shn_top ] || out=$out_root/$build/$top
  mkdir -p "$out"

  # Count cells, flops and macros by unit in a run that keeps the hierarchy,
  # unless SYNTH_BY_UNIT=0
  if [ "${SYNTH_BY_UNIT:-1}" != 0 ]; then
    echo "synth: yosys $build by unit, log in $out/units.log"
    start=$SECONDS
    BUILD=$build SYNTH_OUT=$out SYNTH_UNITS=1 \
      yosys -q -l "$out/units.log" -c syn/synth.tcl
    echo "synth: $build by unit took $((SECONDS - start)) s," \
      "peak memory $(awk '/MEM:/ {print $(NF-2), $(NF-1); exit}' "$out/units.log")"
    python3 - "$out/units_stat.txt" "$out/units.txt" "$top" <<'PY'
import re, sys
top = sys.argv[3]
units = {}
module = None
for line in open(sys.argv[1]):
    head = re.match(r"=== (.+) ===", line)
    if head:
        module = None if " " in head.group(1) else head.group(1)
        continue
    count = re.match(r"\s+(\d+)\s+(?:[-0-9.E+]+\s+)?(\S+)\s*$", line)
    if not module or not count:
        continue
    path = module.split("$", 1)[1] if "$" in module else module
    if top != "shn_top":
        unit = path.split(top + ".", 1)[1].split(".")[0] if path.startswith(top + ".") else top
    else:
        unit = path.split("u_slice.", 1)[1].split(".")[0] if "u_slice." in path else path
        if "u_slice" in path and "u_slice." not in path:
            unit = "shn_slice"
    row = units.setdefault(unit, [0, 0, 0])
    number, kind = int(count.group(1)), count.group(2)
    if re.search(r"fake(ram|regfile)", kind):
        row[2] += number
    elif re.search(r"DFF|DHL|DLL", kind):
        row[1] += number
    if re.match(r"[A-Z]", kind) and not kind.startswith("fake"):
        row[0] += number
with open(sys.argv[2], "w") as table:
    total = [0, 0, 0]
    table.write(f"{'unit':<20}{'cells':>10}{'flops':>10}{'macros':>8}\n")
    for unit, row in sorted(units.items(), key=lambda item: -item[1][0]):
        table.write(f"{unit:<20}{row[0]:>10}{row[1]:>10}{row[2]:>8}\n")
        total = [a + b for a, b in zip(total, row)]
    table.write(f"{'total':<20}{total[0]:>10}{total[1]:>10}{total[2]:>8}\n")
PY
    sed "s/^/synth: $build /" "$out/units.txt"
  fi

  echo "synth: yosys $build, log in $out/yosys.log"
  start=$SECONDS
  BUILD=$build SYNTH_OUT=$out \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl

  echo "synth: $build took $((SECONDS - start)) s," \
    "peak memory $(awk '/MEM:/ {print $(NF-2), $(NF-1); exit}' "$out/yosys.log")"

  echo "synth: opensta $build at the slow corner, log in $out/sta.log"
  SYNTH_OUT=$out sta -no_init -no_splash -exit syn/sta.tcl \
    >"$out/sta.log" 2>&1 || { tail -20 "$out/sta.log"; exit 1; }

  # Summarize cells, flops, macros and slack
  cells=$(awk '$NF == "cells" {print $1; exit}' "$out/stat.txt")
  # Count with awk alone, because a grep without a match ends the script
  flops=$(awk '/^ +[0-9]+ .*(DFF|DHL|DLL)/ {s += $1} END {print s + 0}' "$out/stat.txt")
  macros=$(awk '/^ +[0-9]+ .*fake(ram|regfile)/ {s += $1} END {print s + 0}' "$out/stat.txt")
  setup=$(awk '/^worst setup slack/ {print $NF}' "$out/sta.log")
  hold=$(awk '/^worst hold slack/ {print $NF}' "$out/sta.log")
  start=$(awk '/^Startpoint:/ {print $2; exit}' "$out/sta.log")
  end=$(awk '/^Endpoint:/ {print $2; exit}' "$out/sta.log")
  echo "synth: $build cells $cells flops $flops macros $macros" \
    "setup slack $setup ps hold slack $hold ps"
  echo "synth: $build worst path from $start to $end"
done

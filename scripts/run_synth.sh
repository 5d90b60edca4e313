#!/usr/bin/env bash
# Full-size synthesis and timing in ASAP7
set -euo pipefail

cd "$(dirname "$0")/.."
builds=${*:-${BUILD:-small large}}
out_root=${OUT:-build}/synth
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
  out=$out_root/$build
  mkdir -p "$out"

  echo "synth: yosys $build, log in $out/yosys.log"
  BUILD=$build SYNTH_OUT=$out \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl

  echo "synth: opensta $build at the slow corner, log in $out/sta.log"
  SYNTH_OUT=$out sta -no_init -no_splash -exit syn/sta.tcl \
    >"$out/sta.log" 2>&1 || { tail -20 "$out/sta.log"; exit 1; }

  # Summarize cells, flops, macros and slack
  cells=$(awk '$NF == "cells" {print $1; exit}' "$out/stat.txt")
  flops=$(grep -E '^ +[0-9]+ .*(DFF|DHL|DLL)' "$out/stat.txt" | awk '{s += $1} END {print s + 0}')
  macros=$(grep -E '^ +[0-9]+ .*fake(ram|regfile)' "$out/stat.txt" | awk '{s += $1} END {print s + 0}')
  setup=$(awk '/^worst setup slack/ {print $NF}' "$out/sta.log")
  hold=$(awk '/^worst hold slack/ {print $NF}' "$out/sta.log")
  start=$(awk '/^Startpoint:/ {print $2; exit}' "$out/sta.log")
  end=$(awk '/^Endpoint:/ {print $2; exit}' "$out/sta.log")
  echo "synth: $build cells $cells flops $flops macros $macros" \
    "setup slack $setup ps hold slack $hold ps"
  echo "synth: $build worst path from $start to $end"
done

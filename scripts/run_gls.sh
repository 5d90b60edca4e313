#!/usr/bin/env bash
# Macro tiling check and gate-level simulation of the small build
set -euo pipefail

usage="usage: run_gls.sh [small-build netlist of shn_top or shn_slice], default \$OUT/synth/small/shn_top.v"
[ $# -le 1 ] || { echo "$usage"; exit 2; }

# Resolve the netlist before leaving the caller's folder
out_root=$(realpath -m "${OUT:-build}")
netlist=$(realpath -m "${1:-$out_root/synth/small/shn_top.v}")
cd "$(dirname "$0")/.."
out=$out_root/gls
export TMPDIR=/tmp
mkdir -p "$out"

# Check the inputs before any build
if [ ! -s "$netlist" ]; then
  echo "gls: FAIL no netlist at $netlist (make synth BUILD=small writes one)"
  exit 1
fi
# Wrap a slice netlist, such as the layout flow's, in the top of one slice
if grep -q "^module shn_top *(" "$netlist"; then
  shell=()
elif grep -q "^module shn_slice *(" "$netlist"; then
  shell=(syn/sim/shn_gls_top.v)
else
  echo "gls: FAIL $netlist has no module shn_top or shn_slice"
  exit 1
fi
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cell_models=("$cells"/*RVT*.v)
shopt -u nullglob
if [ ${#cell_models[@]} -eq 0 ] || [ ! -f "$cells/empty.v" ]; then
  echo "gls: FAIL no ASAP7 RVT cell models in $cells"
  exit 1
fi
echo "gls: netlist $netlist${shell:+, with the top of syn/sim/shn_gls_top.v}"

# Check the macro tiling against a reference array
echo "gls: building the macro tiling testbench"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1 \
  -DSHN_ASAP7 -Irtl/include rtl/lib/shn_macro_ram_1p.sv rtl/lib/shn_macro_ram_1r1w.sv \
  rtl/lib/shn_ram_1r1w.sv rtl/lib/shn_fifo.sv \
  syn/sim/asap7_macro_models.v syn/sim/tb_shn_macro_ram.sv \
  --top-module tb_shn_macro_ram -Mdir "$out/tiling" -o Vtb >"$out/tiling.build.log" 2>&1 ||
  { tail -20 "$out/tiling.build.log"; exit 1; }
echo "gls: running the macro tiling testbench"
"$out/tiling/Vtb" +verilator+seed+1 | tee "$out/tiling.log"
grep -qx "TEST PASSED" "$out/tiling.log"

# Compile the netlist with the cell and macro models
echo "gls: compiling the netlist with the ASAP7 cell models"
iverilog -g2012 -o "$out/netlist.vvp" -s tb_shn_gls \
  "${cell_models[@]}" "$cells"/empty.v syn/sim/asap7_macro_models.v \
  "$netlist" ${shell[@]+"${shell[@]}"} syn/sim/tb_shn_gls.sv >"$out/netlist.build.log" 2>&1 ||
  { tail -20 "$out/netlist.build.log"; exit 1; }

# Stop on a port width mismatch, which Icarus only warns about, because the
# bench drives the ports of the small build
if grep -q "Port .* expects .* bits" "$out/netlist.build.log"; then
  echo "gls: FAIL the netlist ports are not those of the small build:"
  grep "Port .* expects .* bits" "$out/netlist.build.log" | head -5
  exit 1
fi

# Run the read tests from X
echo "gls: running the netlist"
vvp -n "$out/netlist.vvp" | tee "$out/netlist.log"
grep -qx "TEST PASSED" "$out/netlist.log"
echo "gls: netlist passed"

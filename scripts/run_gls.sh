#!/usr/bin/env bash
# Macro tiling check and gate-level simulation of the small build
set -euo pipefail

cd "$(dirname "$0")/.."
out_root=${OUT:-build}
out=$out_root/gls
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# Check the macro tiling against a reference array
echo "gls: building the macro tiling testbench"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1 \
  -DSHN_ASAP7 -Irtl/include rtl/lib/shn_macro_ram_1p.sv rtl/lib/shn_macro_ram_1r1w.sv \
  rtl/lib/shn_ram_1r1w.sv rtl/lib/shn_fifo.sv \
  syn/sim/asap7_macro_models.v syn/sim/tb_shn_macro_ram.sv \
  --top-module tb_shn_macro_ram -Mdir "$out/tiling" -o Vtb >"$out/tiling.build.log" 2>&1 ||
  { tail -20 "$out/tiling.build.log"; exit 1; }
"$out/tiling/Vtb" +verilator+seed+1 | tee "$out/tiling.log"
grep -qx "TEST PASSED" "$out/tiling.log"

# Synthesize the small build unless its netlist exists
netlist=$out_root/synth/small/shn_top.v
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist yet, synthesizing the small build"
  OUT=$out_root bash scripts/run_synth.sh small
fi

# Run the read-miss test on the netlist from X
echo "gls: compiling $netlist with the ASAP7 cell models"
iverilog -g2012 -o "$out/netlist.vvp" -s tb_shn_gls \
  "$cells"/*RVT*.v "$cells"/empty.v syn/sim/asap7_macro_models.v \
  "$netlist" syn/sim/tb_shn_gls.sv >"$out/netlist.build.log" 2>&1 ||
  { tail -20 "$out/netlist.build.log"; exit 1; }
echo "gls: running the netlist"
vvp -n "$out/netlist.vvp" | tee "$out/netlist.log"
grep -qx "TEST PASSED" "$out/netlist.log"

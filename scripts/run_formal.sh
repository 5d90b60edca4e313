#!/usr/bin/env bash
# Slice proofs at 2 agents, 2 lines and 4 trackers
set -u

cd "$(dirname "$0")/.."
export TMPDIR=/tmp

OUT=${OUT:-build}/formal
TASKS=${TASKS:-"bmc prove"}
PROPS=${PROPS:-"tracker credit snoop filter complete conform"}
SEEDS=${SEEDS:-"1 2 3"}
mkdir -p "$OUT"

declare -A title=(
  [tracker]="one active tracker per line"
  [credit]="credit conservation"
  [snoop]="exact-once snoop responses"
  [filter]="filter and agent agreement"
  [complete]="answer within the completion bound"
  [conform]="message conformance"
)

bound=$(sed -n 's/.*parameter int CompleteBound = \([0-9]*\).*/\1/p' formal/shn_formal_top.sv)
results=()

# Run one sby task and describe its outcome
run_task() {
  local prop=$1 task=$2 dir=$OUT/${1}_$2 start elapsed status depth line
  echo "formal: $prop $task"
  start=$(date +%s)
  sby -f -d "$dir" "formal/shn_$prop.sby" "$task" >"$dir.log" 2>&1
  elapsed=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null || echo ERROR)
  depth=$(sed -n "s/^$task: depth \([0-9]*\)/\1/p" "formal/shn_$prop.sby")
  case "$task/$status" in
    bmc/PASS)
      line="passed BMC to depth $depth"
      if [ "$prop" = complete ] && [ "$depth" -le "$bound" ]; then
        line="$line, below the bound of $bound cycles, so undecided"
      fi
      ;;
    prove/PASS) line="proved" ;;
    */FAIL) line="failed, trace in $dir/engine_0" ;;
    *) line="undecided ($status)" ;;
  esac
  results+=("$(printf '%-40s %-6s %s (%ss)' "${title[$prop]}" "$task" "$line" "$elapsed")")
  echo "formal: $prop $task: $line (${elapsed}s)"
}

for prop in $PROPS; do
  for task in $TASKS; do
    run_task "$prop" "$task"
  done
done

# Run the concurrent forms in Verilator
echo "formal: building the harness in Verilator"
start=$(date +%s)
sim_line="failed to build"
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j 4 -CFLAGS -O1 -Irtl/include \
  -f rtl/shn_formal.f formal/shn_formal_agents.sv formal/shn_formal_mem.sv \
  formal/shn_formal_top.sv formal/shn_formal_sva.sv formal/tb_shn_formal.sv \
  --top-module tb_shn_formal -Mdir "$OUT/sim" -o Vtb >"$OUT/sim.build.log" 2>&1; then
  sim_line="passed on seeds $SEEDS"
  for seed in $SEEDS; do
    echo "formal: SVA run, seed $seed"
    if ! "$OUT/sim/Vtb" +verilator+seed+"$seed" >"$OUT/sim_$seed.log" 2>&1 ||
      ! grep -qx "TEST PASSED" "$OUT/sim_$seed.log"; then
      sim_line="failed on seed $seed, see $OUT/sim_$seed.log"
      break
    fi
    grep "^done:" "$OUT/sim_$seed.log"
  done
fi
elapsed=$(($(date +%s) - start))
results+=("$(printf '%-40s %-6s %s (%ss)' "concurrent SVA in Verilator" "sim" "$sim_line" "$elapsed")")

echo
echo "formal results"
printf '%s\n' "${results[@]}"

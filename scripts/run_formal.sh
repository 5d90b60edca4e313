#!/usr/bin/env bash
# Slice proofs at 2 agents, 2 lines and 4 trackers
set -u

cd "$(dirname "$0")/.."
export TMPDIR=/tmp

OUT=${OUT:-build}/formal
JOBS=${JOBS:-3}
PROPS=${PROPS:-"ext conform snoop filter credit grant tracker complete"}
TASKS=${TASKS:-"bmc kind cover"}
SEEDS=${SEEDS:-"1 2 3"}
KNOWN=${KNOWN:-formal/known_failures.list}
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
rm -f "$OUT"/*.result "$OUT"/*.pass

declare -A title=(
  [tracker]="one active tracker per line"
  [credit]="link credit conservation"
  [grant]="retry and grant credits"
  [snoop]="exact-once snoop responses"
  [filter]="filter and agent agreement"
  [complete]="answer within the completion bound"
  [conform]="message conformance"
  [ext]="every property, atomics and APB"
)

sources="formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_apb.sv formal/shn_formal_top.sv"
bound=$(sed -n 's/.*parameter int CompleteBound = \([0-9]*\).*/\1/p' formal/shn_formal_top.sv)

# Read an option of one task from its sby file
task_opt() {
  sed -n "s/^$2: $3 \([0-9]*\)/\1/p" "formal/shn_$1.sby"
}

# Run one sby task and write its outcome to a result file
run_task() {
  local prop=$1 task=$2 dir=$OUT/${1}_$2 start elapsed status depth limit line reached pass=0
  start=$(date +%s)
  nice sby -f -d "$dir" "$OUT/shn_$prop.sby" "$task" >"$dir.log" 2>&1
  elapsed=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null || echo ERROR)
  # An abc engine can find a failure whose trace then fails to convert
  grep -q "Status returned by engine: FAIL" "$dir.log" && status=FAIL
  depth=$(task_opt "$prop" "$task" depth)
  limit=$(task_opt "$prop" "$task" timeout)
  reached=$(grep -o 'Checking assertions in step [0-9]*' "$dir.log" | tail -1 | awk '{print $NF}')
  case "$task/$status" in
    bmc/PASS | deep/PASS)
      line="passed BMC to depth $depth"
      pass=1
      if [ "$prop" = complete ] && [ "$depth" -le "$bound" ]; then
        line="undecided, passed BMC to depth $depth, below the bound of $bound cycles"
        pass=0
      fi
      ;;
    bmc/TIMEOUT | deep/TIMEOUT)
      line="undecided, stopped by the ${limit} s limit"
      [ -n "$reached" ] && line="undecided, no failure in steps 0 to $((reached - 1)), stopped by the ${limit} s limit"
      ;;
    prove/PASS | kind/PASS)
      line="proved"
      pass=1
      ;;
    prove/TIMEOUT | kind/TIMEOUT) line="undecided, stopped by the ${limit} s limit" ;;
    kind/FAIL | kind/UNKNOWN | kind/ERROR)
      if grep -q "trace_induct\|induction" "$dir.log" && grep -q "pass for basecase" "$dir.log"; then
        line="undecided, the induction step fails at depth $depth"
      else
        line="failed, trace in $dir/engine_0"
      fi
      ;;
    cover/PASS)
      line="snoop reached, trace in $dir/engine_0"
      [ "$prop" = ext ] && line="every cover point reached, traces in $dir/engine_0"
      pass=1
      ;;
    cover/FAIL)
      line="undecided, no snoop can reach a port within depth $depth"
      [ "$prop" = ext ] && line="failed, a cover point is not reached within depth $depth"
      ;;
    cover/TIMEOUT) line="undecided, stopped by the ${limit} s limit" ;;
    */FAIL) line="failed, trace in $dir/engine_0" ;;
    *) line="undecided ($status)" ;;
  esac
  printf '%-36s %-6s %s (%s s)\n' "${title[$prop]}" "$task" "$line" "$elapsed" >"$dir.result"
  [ "$pass" = 1 ] && touch "$dir.pass"
  echo "formal: $prop $task: $line (${elapsed} s)"
}

# Read and flatten the harness once with the checks of every property
defines=""
for prop in $PROPS; do [ "$prop" = ext ] || defines="$defines -D SHN_FP_${prop^^}"; done
if [ -n "$defines" ]; then
  echo "formal: reading and flattening the harness"
  if ! nice yosys -q -l "$OUT/flat.log" -p "read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL \
    $defines -f rtl/shn_formal.f $sources --top shn_formal_top; script formal/shn_formal_flat.ys; \
    write_rtlil $OUT/shn_formal_flat.il" >/dev/null 2>&1; then
    echo "formal: the harness did not read, see $OUT/flat.log"
    exit 1
  fi
fi

# Read and flatten the extended harness, which adds atomics and APB
# accesses, with the checks of every property
if [[ " $PROPS " == *" ext "* ]]; then
  echo "formal: reading and flattening the extended harness"
  ext_defines="-D SHN_FORMAL_EXT"
  for prop in tracker credit grant snoop filter complete conform apb; do
    ext_defines="$ext_defines -D SHN_FP_${prop^^}"
  done
  if ! nice yosys -q -l "$OUT/ext_flat.log" -p "read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL \
    $ext_defines -f rtl/shn_formal.f $sources --top shn_formal_top; script formal/shn_formal_flat.ys; \
    write_rtlil $OUT/shn_formal_ext_flat.il" >/dev/null 2>&1; then
    echo "formal: the extended harness did not read, see $OUT/ext_flat.log"
    exit 1
  fi
  sed -e '/^\[script\]/,$d' formal/shn_ext.sby >"$OUT/shn_ext.sby"
  cat >>"$OUT/shn_ext.sby" <<EOF
[script]
read_rtlil shn_formal_ext_flat.il
bmc: delete t:\$cover
cover: chformal -lower
cover: delete t:\$assert t:\$cover %u */c_ext_* %d
script shn_formal_ext_reduce.ys

[files]
$OUT/shn_formal_ext_flat.il
$PWD/formal/shn_formal_ext_reduce.ys
EOF
fi

# Give each property a copy of its sby file that starts from the flat
# design and drops the checks of the other properties
for prop in $PROPS; do
  [ "$prop" = ext ] && continue
  sed -e '/^\[script\]/,$d' "formal/shn_$prop.sby" >"$OUT/shn_$prop.sby"
  cat >>"$OUT/shn_$prop.sby" <<EOF
[script]
read_rtlil shn_formal_flat.il
chformal -lower
delete t:\$assert t:\$cover %u */*_$prop %d
script shn_formal_reduce.ys

[files]
$OUT/shn_formal_flat.il
$PWD/formal/shn_formal_reduce.ys
EOF
done

# Start every task that its sby file defines, at most JOBS at a time
for prop in $PROPS; do
  for task in $TASKS; do
    grep -qx "$task" <(sed -n '/^\[tasks\]/,/^$/p' "formal/shn_$prop.sby") || continue
    while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
    echo "formal: starting $prop $task"
    run_task "$prop" "$task" &
  done
done
wait

# A snoop property that no snoop reaches within the depth is undecided
cover_depth=$(task_opt snoop cover depth)
if [ -f "$OUT/snoop_bmc.pass" ] && grep -q "no snoop can reach" "$OUT/snoop_cover.result" 2>/dev/null &&
  [ "$(task_opt snoop bmc depth)" -le "$cover_depth" ]; then
  sed -i 's/ passed BMC to depth \([0-9]*\)/ undecided, passed BMC to depth \1, which no snoop reaches/' \
    "$OUT/snoop_bmc.result"
  rm -f "$OUT/snoop_bmc.pass"
fi

# Run the concurrent forms in Verilator
if [ "${SIM:-1}" = 1 ]; then
  echo "formal: building the harness in Verilator"
  start=$(date +%s)
  sim_line="failed to build"
  sim_pass=0
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j "$JOBS" -CFLAGS -O1 -Irtl/include -DSHN_FORMAL_EXT \
    -f rtl/shn_formal.f $sources formal/shn_formal_sva.sv formal/tb_shn_formal.sv \
    --top-module tb_shn_formal -Mdir "$OUT/sim" -o Vtb >"$OUT/sim.build.log" 2>&1; then
    sim_line="passed on seeds $SEEDS"
    sim_pass=1
    for seed in $SEEDS; do
      echo "formal: SVA run, seed $seed"
      if ! "$OUT/sim/Vtb" +verilator+seed+"$seed" >"$OUT/sim_$seed.log" 2>&1 ||
        ! grep -qx "TEST PASSED" "$OUT/sim_$seed.log"; then
        sim_line="failed on seed $seed, see $OUT/sim_$seed.log"
        sim_pass=0
        break
      fi
      grep "^done:" "$OUT/sim_$seed.log"
    done
    echo "formal: earliest snoop with every choice at its fastest"
    "$OUT/sim/Vtb" +fast >"$OUT/sim_fast.log" 2>&1
    if ! grep "first snoop" "$OUT/sim_fast.log"; then
      sim_line="$sim_line; fast run gave no snoop"
      sim_pass=0
    fi
  fi
  elapsed=$(($(date +%s) - start))
  printf '%-36s %-6s %s (%s s)\n' "concurrent SVA in Verilator" "sim" "$sim_line" "$elapsed" \
    >"$OUT/sva_sim.result"
  [ "$sim_pass" = 1 ] && touch "$OUT/sva_sim.pass"
fi

# Summarize; anything but a pass fails the run unless it is a listed
# known failure
echo
echo "formal results"
failed=0
for result in "$OUT"/*.result; do
  name=$(basename "$result" .result)
  prop=${name%_*}
  task=${name##*_}
  cat "$result"
  [ -f "$OUT/$name.pass" ] && continue
  reason=$(awk -v p="$prop" -v t="$task" '$1 == p && $2 == t { $1 = ""; $2 = ""; sub(/^ *#? */, ""); print; exit }' \
    "$KNOWN" 2>/dev/null)
  # Only an undecided task can be a known failure; a counterexample always fails
  if [ -n "$reason" ] && grep -q " undecided" "$result"; then
    echo "    known failure: $reason"
  else
    echo "    not in $KNOWN"
    failed=1
  fi
done

if [ "$failed" = 1 ]; then
  echo "formal: not every check passed"
  exit 1
fi
echo "formal: every check passed or is a listed known failure"

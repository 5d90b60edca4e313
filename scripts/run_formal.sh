#!/usr/bin/env bash
# Slice proofs at 2 agents, 2 lines and 4 trackers
set -u

cd "$(dirname "$0")/.."
export TMPDIR=/tmp

OUT=${OUT:-build}/formal
JOBS=${JOBS:-3}
NICE=${NICE:-10}
PROPS=${PROPS:-"conform ext complete grant tracker filter credit ends snoop"}
TASKS=${TASKS:-"bmc kind cover"}
# Take none for an empty list, since an empty PROPS or TASKS means every one
[ "$PROPS" = none ] && PROPS=""
[ "$TASKS" = none ] && TASKS=""
SEEDS=${SEEDS:-"1 2 3"}
KNOWN=${KNOWN:-formal/known_failures.list}
SEEDLIST=${SEEDLIST:-formal/seeds.list}
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
rm -f "$OUT"/*.result "$OUT"/*.pass "$OUT"/*.ok "$OUT"/*.end "$OUT"/*.why

declare -A title=(
  [tracker]="one active tracker per line"
  [credit]="link credit conservation"
  [grant]="retry and grant credits"
  [snoop]="exact-once snoop responses"
  [filter]="filter and agent agreement"
  [complete]="answer within the completion bound"
  [conform]="message conformance"
  [ext]="every property, atomics and APB"
  [ends]="end of an atomic and an offboarding"
)

sources="formal/shn_formal_agents.sv formal/shn_formal_mem.sv formal/shn_formal_apb.sv formal/shn_formal_top.sv"
bound=$(sed -n 's/.*parameter int CompleteBound = \([0-9]*\).*/\1/p' formal/shn_formal_top.sv)

# Read an option of one task from its sby file
task_opt() {
  sed -n "s/^$2: $3 \([0-9]*\)/\1/p" "formal/shn_$1.sby"
}

# Run one sby task and write its outcome to a result file
run_task() {
  local prop=$1 task=$2 seed=${3:-} dir=$OUT/${1}_$2${3:+_$3} start elapsed status depth limit line reached
  local from="" pass=0
  [ -n "$seed" ] && from=" from $(seed_name "$prop" "$seed")"
  start=$(date +%s)
  nice -n "$NICE" sby -f -d "$dir" "$OUT/shn_$prop${seed:+_$seed}.sby" "$task" >"$dir.log" 2>&1
  elapsed=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null || echo ERROR)
  # A limit reached before the model is built leaves a traceback and no status
  [ "$status" = ERROR ] && grep -q "terminate(timeout=True)" "$dir.log" && status=TIMEOUT
  # An abc engine can find a failure whose trace then fails to convert
  grep -q "Status returned by engine: FAIL" "$dir.log" && status=FAIL
  depth=$(task_opt "$prop" "$task" depth)
  limit=$(task_opt "$prop" "$task" timeout)
  reached=$(grep -o 'Checking assertions in step [0-9]*' "$dir.log" | tail -1 | awk '{print $NF}')
  case "$task/$status" in
    bmc/PASS | deep/PASS)
      line="passed BMC to depth $depth$from"
      pass=1
      if [ "$prop" = complete ] && [ "$depth" -le "$bound" ]; then
        line="undecided, passed BMC to depth $depth, below the bound of $bound cycles"
        pass=0
      fi
      ;;
    bmc/TIMEOUT | deep/TIMEOUT)
      line="undecided, stopped by the ${limit} s limit"
      [ -n "$reached" ] && line="undecided, no failure in steps 0 to $((reached - 1))$from, stopped by the ${limit} s limit"
      ;;
    prove/PASS | kind/PASS | pdr/PASS)
      line="proved"
      pass=1
      ;;
    prove/TIMEOUT | kind/TIMEOUT | pdr/TIMEOUT) line="undecided, stopped by the ${limit} s limit" ;;
    kind/FAIL | kind/UNKNOWN | kind/ERROR)
      if grep -q "trace_induct\|induction" "$dir.log" && grep -q "pass for basecase" "$dir.log"; then
        line="undecided, the induction step fails at depth $depth"
      else
        line="failed, trace in $dir/engine_0"
      fi
      ;;
    cover/PASS)
      # Take step 0 when sby names no step, which it does for a cover hit at once
      reached=$(grep -o 'reached cover statement .* step [0-9]*' "$dir.log" | head -1 | awk '{print $NF}')
      reached=${reached:-0}
      line="snoop reached in step $reached$from, trace in $dir/engine_0"
      [ "$prop" = ends ] && line="end reached in step $reached$from, trace in $dir/engine_0"
      [ "$prop" = ext ] && line="every cover point reached, traces in $dir/engine_0"
      pass=1
      # Fail a start state that is already at its end, because its BMC task
      # would then check nothing up to the end
      if [ "$prop" = ends ] && [ "$reached" = 0 ]; then
        line="failed, the start state$from is already at its end"
        pass=0
      fi
      ;;
    cover/FAIL)
      line="undecided, no snoop is sent or unanswered within depth $depth$from"
      [ "$prop" = ends ] && line="undecided, the end is not reached within depth $depth$from"
      [ "$prop" = ext ] && line="failed, a cover point is not reached within depth $depth"
      ;;
    cover/TIMEOUT) line="undecided, stopped by the ${limit} s limit" ;;
    */FAIL)
      line="failed, trace in $dir/engine_0"
      compgen -G "$dir/engine_0/trace*.vcd" >/dev/null || line="failed, counterexample without a trace, see $dir.log"
      ;;
    # A crash is never undecided, so that a listed task cannot hide one
    */ERROR) line="failed, sby ended with an error, see $dir.log" ;;
    *) line="undecided ($status)" ;;
  esac
  printf '%-36s %-6s %s (%s s)\n' "${title[$prop]}" "$task" "$line" "$elapsed" >"$dir.result"
  [ "$pass" = 1 ] && touch "$dir.pass"
  echo "formal: $prop $task${seed:+ $seed}: $line (${elapsed} s)"
}


# End a preparation job, which the jobs that need it wait for
prepared() {
  local name=$1 why=${2:-}
  if [ -z "$why" ]; then
    touch "$OUT/$name.ok"
    echo "formal: $name ready"
  else
    echo "$why" >"$OUT/$name.why"
    echo "formal: $why"
  fi
  touch "$OUT/$name.end"
}

# Read and flatten the harness once with the checks of every property
defines=""
for prop in $PROPS; do [ "$prop" = ext ] || [ "$prop" = ends ] || defines="$defines -D SHN_FP_${prop^^}"; done
flatten_harness() {
  echo "formal: reading and flattening the harness"
  if nice -n "$NICE" yosys -q -l "$OUT/flat.log" -p "read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL \
    $defines -f rtl/shn_formal.f $sources --top shn_formal_top; script formal/shn_formal_flat.ys; \
    write_rtlil $OUT/shn_formal_flat.il" >/dev/null 2>&1; then
    prepared flat
  else
    prepared flat "the harness did not read, see $OUT/flat.log"
  fi
}

# Read and flatten the extended harness, which adds atomics and APB
# accesses, with the checks of every property
ext_defines="-D SHN_FORMAL_EXT"
for prop in tracker credit grant snoop filter complete conform apb; do
  ext_defines="$ext_defines -D SHN_FP_${prop^^}"
done
flatten_ext_harness() {
  echo "formal: reading and flattening the extended harness"
  if nice -n "$NICE" yosys -q -l "$OUT/ext_flat.log" -p "read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL \
    $ext_defines -f rtl/shn_formal.f $sources --top shn_formal_top; script formal/shn_formal_flat.ys; \
    write_rtlil $OUT/shn_formal_ext_flat.il" >/dev/null 2>&1; then
    prepared ext_flat
  else
    prepared ext_flat "the extended harness did not read, see $OUT/ext_flat.log"
  fi
}
if [[ " $PROPS " == *" ext "* || " $PROPS " == *" ends "* ]]; then
  sed -e '/^\[script\]/,$d' formal/shn_ext.sby >"$OUT/shn_ext.sby"
  cat >>"$OUT/shn_ext.sby" <<EOF
[script]
read_rtlil shn_formal_ext_flat.il
bmc: delete t:\$cover
cover: chformal -lower
cover: delete t:\$assert t:\$cover %u */c_ext_* %d
cover: delete */c_ext_*_end
script shn_formal_ext_reduce.ys

[files]
$OUT/shn_formal_ext_flat.il
$PWD/formal/shn_formal_ext_reduce.ys
EOF
fi

# List the tasks of one property that TASKS selects
selected_tasks() {
  local task
  for task in $(sed -n '/^\[tasks\]/,/^$/p' "formal/shn_$1.sby" | sed '1d'); do
    [[ " $TASKS " == *" $task "* ]] && echo "$task"
  done
}

# List the start states of one property, or nothing for a start from reset
prop_seeds() {
  awk -v p="$1" '$1 == p { print $2 }' "$SEEDLIST"
}

# Describe a start state in words
seed_name() {
  awk -v p="$1" -v s="$2" '$1 == p && $2 == s {
    run = $4 == "+fast" ? "the fastest run" : "seed " substr($4, index($4, "seed+") + 5)
    if ($4 == "+fast" && $5 != "") run = "the fastest run with " substr($5, 2)
    where = "at edge " $3
    if ($3 ~ /^@/) {
      split(substr($3, 2), part, ":")
      step = part[2] < 0 ? -part[2] : part[2]
      where = sprintf("%d cycle%s %s its snoop %d", step, step == 1 ? "" : "s",
        part[2] < 0 ? "before" : "after", part[1])
    }
    print "the state of " run ($3 ~ /^@/ ? ", " : " ") where; exit }' "$SEEDLIST"
}

# Build the harness in Verilator, the default one for the start states of
# the snoop tasks and the extended one for the concurrent assertions
build_harness() {
  local name=$1 defines=${2:-}
  echo "formal: building the $name harness in Verilator"
  # shellcheck disable=SC2086
  if nice -n "$NICE" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j 2 -CFLAGS -O1 -Irtl/include $defines \
    -f rtl/shn_formal.f $sources formal/shn_formal_sva.sv formal/tb_shn_formal.sv \
    --top-module tb_shn_formal -Mdir "$OUT/$name" -o Vtb >"$OUT/$name.build.log" 2>&1; then
    prepared "$name"
  else
    prepared "$name" "the $name harness did not build, see $OUT/$name.build.log"
  fi
}
# Give each property a copy of its sby file that starts from the flat
# design and drops the checks of the other properties
for prop in $PROPS; do
  [ "$prop" = ext ] || [ "$prop" = ends ] && continue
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

# Prepare one start state: record the seed run up to its edge, replay the
# choices on the flat design from reset and keep the last state as the
# initial state. The replay fails if a check fails on the way.
prepare_seed() {
  local prop=$1 seed=$2 edge plusargs sim=sim flat=shn_formal_flat.il reduce=shn_formal_reduce.ys
  local keep="delete t:\$assert t:\$cover %u */*_$prop %d"
  # An end of the extended harness keeps every property and its own cover
  if [ "$prop" = ends ]; then
    sim=sim_ext
    flat=shn_formal_ext_flat.il
    reduce=shn_formal_ext_reduce.ys
    keep="delete t:\$cover */c_ext_${seed}_end %d"
  fi
  read -r edge plusargs < <(awk -v p="$prop" -v s="$seed" \
    '$1 == p && $2 == s { $1 = ""; $2 = ""; print; exit }' "$SEEDLIST")
  # Find the edge from the snoop it is tied to, so that a change of the
  # slice's timing moves the start state with its snoop
  if [[ $edge == @* ]]; then
    local nth=${edge#@} snoop
    nth=${nth%%:*}
    # shellcheck disable=SC2086
    "$OUT/$sim/Vtb" $plusargs +record="$OUT/seed_${prop}_$seed.probe" +record_cycles=2000 \
      >"$OUT/seed_${prop}_$seed.probe.log" 2>&1
    snoop=$(grep -o '^record: cycle [0-9]*, Snp' "$OUT/seed_${prop}_$seed.probe.log" |
      sed -n "${nth}p" | awk '{print $3}' | tr -d ,)
    [ -n "$snoop" ] || return 1
    edge=$((snoop + ${edge#*:}))
    echo "formal: $seed: snoop $nth leaves in cycle $snoop, start state at edge $edge"
  fi
  # shellcheck disable=SC2086
  "$OUT/$sim/Vtb" $plusargs +record="$OUT/seed_${prop}_$seed.rec" +record_cycles="$edge" \
    >"$OUT/seed_${prop}_$seed.log" 2>&1
  python3 scripts/formal_seed.py "$OUT/seed_${prop}_$seed.rec" "$OUT/seed_${prop}_$seed.yw" --cycles "$edge" \
    >>"$OUT/seed_${prop}_$seed.log" 2>&1 || return 1
  nice -n "$NICE" yosys -q -l "$OUT/seed_${prop}_$seed.ys.log" -p "read_rtlil $OUT/$flat; \
    chformal -lower; $keep; \
    sim -r $OUT/seed_${prop}_$seed.yw -w -assert; script formal/$reduce; \
    write_rtlil $OUT/seed_${prop}_$seed.il" >/dev/null 2>&1 || return 1
  sed -e '/^\[script\]/,$d' "formal/shn_$prop.sby" >"$OUT/shn_${prop}_$seed.sby"
  cat >>"$OUT/shn_${prop}_$seed.sby" <<EOF
[script]
read_rtlil seed_${prop}_$seed.il

[files]
$OUT/seed_${prop}_$seed.il
EOF
}

# Prepare the start state of one property, which its tasks then wait for
prepare_start() {
  local prop=$1 seed=$2
  echo "formal: preparing $prop from $(seed_name "$prop" "$seed")"
  if ! prepare_seed "$prop" "$seed"; then
    prepared "seed_${prop}_$seed" "the replay of $seed did not finish, see $OUT/seed_${prop}_$seed.log and $OUT/seed_${prop}_$seed.ys.log"
    return
  fi
  grep "^record:" "$OUT/seed_${prop}_$seed.log" | sed "s/^record:/formal: $seed:/"
  prepared "seed_${prop}_$seed"
}

# Run the concurrent forms in Verilator
run_sva() {
  local start sim_line="failed to build, see $OUT/sim_ext.build.log" sim_pass=0 seed elapsed
  start=$(date +%s)
  if [ -f "$OUT/sim_ext.ok" ]; then
    sim_line="passed on seeds $SEEDS"
    sim_pass=1
    for seed in $SEEDS; do
      echo "formal: SVA run, seed $seed"
      if ! "$OUT/sim_ext/Vtb" +verilator+seed+"$seed" >"$OUT/sim_$seed.log" 2>&1 ||
        ! grep -qx "TEST PASSED" "$OUT/sim_$seed.log"; then
        sim_line="failed on seed $seed, see $OUT/sim_$seed.log"
        sim_pass=0
        break
      fi
      grep "^done:" "$OUT/sim_$seed.log"
    done
    echo "formal: earliest snoop with every choice at its fastest"
    "$OUT/sim_ext/Vtb" +fast >"$OUT/sim_fast.log" 2>&1
    if ! grep "first snoop" "$OUT/sim_fast.log"; then
      sim_line="$sim_line; fast run gave no snoop"
      sim_pass=0
    fi
  fi
  elapsed=$(($(date +%s) - start))
  printf '%-36s %-6s %s (%s s)\n' "concurrent SVA in Verilator" "sim" "$sim_line" "$elapsed" \
    >"$OUT/sva_sim.result"
  [ "$sim_pass" = 1 ] && touch "$OUT/sva_sim.pass"
  echo "formal: concurrent SVA in Verilator: $sim_line (${elapsed} s)"
}

# Compositional proofs of single units and unit pairs, each in a harness
# of its own with free inputs where a neighbour would drive them
COMP=${COMP-"complete line agree sfset hazard head fifo snoop arbiter evict"}
[ "$COMP" = none ] && COMP=""
COMP_TASKS_SET=${COMP_TASKS+set}
COMP_TASKS=${COMP_TASKS-"kind cover"}

# The agreement harnesses also run BMC, for the depth that holds if the
# induction step does not close
declare -A comp_tasks=(
  [agree]="kind bmc cover"
  [hazard]="kind cover"
  [head]="pdr cover"
  [sfset]="kind bmc cover"
)

declare -A comp_title=(
  [fifo]="FIFO against its reference queue"
  [snoop]="exact-once snoop responses, units"
  [evict]="one snoop job per eviction entry"
  [line]="one active tracker per line, units"
  [arbiter]="tracker arbiter service bound"
  [complete]="tracker release within its bound"
  [agree]="filter agrees with the agents"
  [hazard]="one head and one tail per line"
  [head]="tracker acts only at its head"
  [sfset]="filter agreement on one set"
)

# Formal sources that a harness reads besides its own file
declare -A comp_files=(
  [fifo]="formal/shn_comp_queue.sv formal/shn_comp_fifo_check.sv"
  [snoop]="formal/shn_comp_queue.sv"
)

# Harnesses whose concurrent forms are bound into a unit testbench, which
# runs in place of a harness testbench
declare -A comp_unit=(
  [hazard]="hazard"
  [head]="tracker_table"
)

# Run one compositional task and write its outcome to a result file
run_comp_task() {
  local name=$1 task=$2 dir=$OUT/comp-${1}_$2 sby=formal/shn_comp_$1.sby start elapsed status depth limit line
  local pass=0
  start=$(date +%s)
  nice -n "$NICE" sby -f -d "$dir" "$sby" "$task" >"$dir.log" 2>&1
  elapsed=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null || echo ERROR)
  # A limit reached before the model is built leaves a traceback and no status
  [ "$status" = ERROR ] && grep -q "terminate(timeout=True)" "$dir.log" && status=TIMEOUT
  grep -q "Status returned by engine: FAIL" "$dir.log" && status=FAIL
  depth=$(sed -n "s/^$task: depth \([0-9]*\)/\1/p" "$sby")
  limit=$(sed -n "s/^$task: timeout \([0-9]*\)/\1/p" "$sby")
  case "$task/$status" in
    kind/PASS)
      line="proved by k-induction at depth $depth"
      pass=1
      ;;
    pdr/PASS)
      line="proved by abc pdr"
      pass=1
      ;;
    bmc/PASS)
      line="passed BMC to depth $depth"
      pass=1
      ;;
    cover/PASS)
      line="every cover point reached within depth $depth"
      pass=1
      ;;
    cover/FAIL) line="failed, a cover point is not reached within depth $depth" ;;
    */TIMEOUT) line="undecided, stopped by the ${limit} s limit" ;;
    kind/FAIL | kind/UNKNOWN | kind/ERROR)
      # A failed induction step after a passing base case decides nothing
      if grep -q "returned pass for basecase" "$dir.log" && grep -q "Temporal induction failed" "$dir.log"; then
        line="undecided, the induction step fails at depth $depth"
      else
        line="failed, trace in $dir/engine_0"
      fi
      ;;
    */FAIL)
      line="failed, trace in $dir/engine_0"
      compgen -G "$dir/engine_0/trace*.vcd" >/dev/null || line="failed, counterexample without a trace, see $dir.log"
      ;;
    */ERROR) line="failed, sby ended with an error, see $dir.log" ;;
    *) line="undecided ($status), see $dir.log" ;;
  esac
  printf '%-36s %-6s %s (%s s)\n' "${comp_title[$name]}" "$task" "$line" "$elapsed" >"$dir.result"
  [ "$pass" = 1 ] && touch "$dir.pass"
  echo "formal: comp-$name $task: $line (${elapsed} s)"
}

# Run a unit testbench with the checks of one harness bound into it, on the
# small build
run_unit_sim() {
  local name=$1 unit=${comp_unit[$1]} dir=$OUT/comp-${1}_sim seed
  echo "formal: building the $unit unit testbench with the $name checks"
  mkdir -p "$OUT/unit"
  if ! nice -n "$NICE" make --no-print-directory "$OUT/unit/unit_${unit}_small/Vtb" BUILD=small VJOBS=1 \
    OUT="$OUT/unit" >"$dir.build.log" 2>&1; then
    line="failed to build, see $dir.build.log"
    return
  fi
  line="passed on seeds $SEEDS"
  pass=1
  for seed in $SEEDS; do
    echo "formal: $unit unit testbench, seed $seed"
    if ! "$OUT/unit/unit_${unit}_small/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      >"$dir.$seed.log" 2>&1 || ! grep -qx "TEST PASSED" "$dir.$seed.log"; then
      line="failed on seed $seed, see $dir.$seed.log"
      pass=0
      return
    fi
  done
}

# Run the concurrent forms of one compositional harness in Verilator
run_comp_sim() {
  local name=$1 start dir=$OUT/comp-${1}_sim line pass=0 seed elapsed
  start=$(date +%s)
  line="failed to build, see $dir.build.log"
  if [ -n "${comp_unit[$name]:-}" ]; then
    run_unit_sim "$name"
    elapsed=$(($(date +%s) - start))
    printf '%-36s %-6s %s (%s s)\n' "${comp_title[$name]}" "sim" "$line" "$elapsed" >"$dir.result"
    [ "$pass" = 1 ] && touch "$dir.pass"
    echo "formal: comp-$name sim: $line (${elapsed} s)"
    return
  fi
  echo "formal: building the $name unit harness in Verilator"
  # shellcheck disable=SC2086
  if nice -n "$NICE" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j 2 -CFLAGS -O1 -Irtl/include -Iformal \
    -f rtl/shn_formal.f ${comp_files[$name]:-} "formal/shn_comp_$name.sv" "formal/tb_shn_comp_$name.sv" \
    --top-module "tb_shn_comp_$name" -Mdir "$dir" -o Vtb >"$dir.build.log" 2>&1; then
    line="passed on seeds $SEEDS"
    pass=1
    for seed in $SEEDS; do
      echo "formal: $name unit harness, seed $seed"
      if ! "$dir/Vtb" +seed="$seed" >"$dir.$seed.log" 2>&1 || ! grep -qx "TEST PASSED" "$dir.$seed.log"; then
        line="failed on seed $seed, see $dir.$seed.log"
        pass=0
        break
      fi
      grep "^done:" "$dir.$seed.log"
    done
  fi
  elapsed=$(($(date +%s) - start))
  printf '%-36s %-6s %s (%s s)\n' "${comp_title[$name]}" "sim" "$line" "$elapsed" >"$dir.result"
  [ "$pass" = 1 ] && touch "$dir.pass"
  echo "formal: comp-$name sim: $line (${elapsed} s)"
}

# Write the result of a task whose preparation failed
not_run() {
  local label=$1 task=$2 name=$3 why=$4
  printf '%-36s %-6s %s\n' "$label" "$task" "failed, not run because $why" >"$OUT/$name.result"
  echo "formal: $name not run because $why"
}

# Queue every job with the preparation jobs it needs and its weight, the
# limit of a task in seconds. A need ending in ? waits for that job to end
# and not for it to succeed.
queue_needs=()
queue_jobs=()
queue_names=()
queue_weights=()
enqueue() {
  queue_needs+=("$1")
  queue_names+=("$2")
  queue_jobs+=("$3")
  queue_weights+=("${4:-0}")
}
first=1000000

# Weigh a task by its limit. A listed known failure counts twice, because it
# runs to the end of its limit, while a task that passes usually ends within
# about half of its own.
weight() {
  local limit=${3:-0}
  if awk -v p="$1" -v t="$2" '$1 == p && $2 == t { found = 1 } END { exit !found }' "$KNOWN" 2>/dev/null; then
    limit=$((limit * 2))
  fi
  echo "$limit"
}

# Start the preparation jobs first, since everything else waits for them
main_tasks=0
seed_harness=0
ext_used=0
for prop in $PROPS; do
  [ -n "$(selected_tasks "$prop")" ] || continue
  case $prop in
    ext) ext_used=1 ;;
    ends) [ -n "$(prop_seeds ends)" ] && ext_used=1 ;;
    *)
      main_tasks=1
      [ -n "$(prop_seeds "$prop")" ] && seed_harness=1
      ;;
  esac
done
[ "$main_tasks" = 1 ] && enqueue "" flat "flatten_harness" "$first"
[ "$ext_used" = 1 ] && enqueue "" ext_flat "flatten_ext_harness" "$first"
[ "$seed_harness" = 1 ] && enqueue "" sim "build_harness sim" "$first"
if [[ " $PROPS " == *" ends "* && -n "$(selected_tasks ends)" && -n "$(prop_seeds ends)" ]] ||
  [ "${SIM:-1}" = 1 ]; then
  enqueue "" sim_ext "build_harness sim_ext -DSHN_FORMAL_EXT" "$first"
fi

# Start the unit testbench runs with the preparations, because each one
# builds a whole unit testbench on one core and then runs three seeds
unit_sims=0
[ "${COMP_SIM:-${SIM:-1}}" = 1 ] && unit_sims=1
if [ "$unit_sims" = 1 ]; then
  for name in $COMP; do
    [ -n "${comp_unit[$name]:-}" ] && enqueue "" "comp-${name}_sim" "run_comp_sim $name" "$first"
  done
fi

# Queue the slice tasks, with one preparation job for each start state,
# which comes just ahead of its tasks
for prop in $PROPS; do
  flat=flat
  harness=sim
  if [ "$prop" = ext ] || [ "$prop" = ends ]; then
    flat=ext_flat
    harness=sim_ext
  fi
  seeds=$(prop_seeds "$prop")
  for task in $(selected_tasks "$prop"); do
    [ -z "$seeds" ] && enqueue "$flat" "${prop}_$task" "run_task $prop $task" \
      "$(weight "$prop" "$task" "$(task_opt "$prop" "$task" timeout)")"
  done
  for seed in $seeds; do
    [ -n "$(selected_tasks "$prop")" ] || continue
    heaviest=0
    for task in $(selected_tasks "$prop"); do
      task_weight=$(weight "$prop" "${task}_$seed" "$(task_opt "$prop" "$task" timeout)")
      [ "$task_weight" -gt "$heaviest" ] && heaviest=$task_weight
    done
    enqueue "$flat $harness" "seed_${prop}_$seed" "prepare_start $prop $seed" "$((heaviest + 1))"
    for task in $(selected_tasks "$prop"); do
      enqueue "seed_${prop}_$seed" "${prop}_${task}_$seed" "run_task $prop $task $seed" \
        "$(weight "$prop" "${task}_$seed" "$(task_opt "$prop" "$task" timeout)")"
    done
  done
done

# Queue the compositional tasks, which need no preparation
for name in $COMP; do
  tasks=$COMP_TASKS
  [ -z "${COMP_TASKS_SET:-}" ] && tasks=${comp_tasks[$name]:-$COMP_TASKS}
  for task in $tasks; do
    grep -qx "$task" <(sed -n '/^\[tasks\]/,/^$/p' "formal/shn_comp_$name.sby") || continue
    limit=$(sed -n "s/^$task: timeout \([0-9]*\)/\1/p" "formal/shn_comp_$name.sby")
    enqueue "" "comp-${name}_$task" "run_comp_task $name $task" "$(weight "comp-$name" "$task" "$limit")"
  done
done

# Queue the short Verilator runs of the harnesses last
[ "${SIM:-1}" = 1 ] && enqueue "sim_ext?" sva_sim "run_sva"
if [ "$unit_sims" = 1 ]; then
  for name in $COMP; do
    [ -z "${comp_unit[$name]:-}" ] && enqueue "" "comp-${name}_sim" "run_comp_sim $name"
  done
fi

# Sort the queue by weight, heaviest first and in the order above among
# equal weights, so that no long solver task starts last and sets the
# length of the run.
mapfile -t order < <(for i in "${!queue_jobs[@]}"; do echo "${queue_weights[$i]:-0} $i"; done |
  sort -s -k1,1nr | awk '{print $2}')
sorted_needs=()
sorted_names=()
sorted_jobs=()
for i in "${order[@]}"; do
  sorted_needs+=("${queue_needs[$i]}")
  sorted_names+=("${queue_names[$i]}")
  sorted_jobs+=("${queue_jobs[$i]}")
done
queue_needs=("${sorted_needs[@]}")
queue_names=("${sorted_names[@]}")
queue_jobs=("${sorted_jobs[@]}")

# Tell whether the needs of a queued job are met: 0 ready, 1 waiting and
# 2 failed, with the reason in need_why
need_why=""
needs_met() {
  local need base
  for need in $1; do
    base=${need%\?}
    [ -f "$OUT/$base.end" ] || return 1
    if [ "$need" = "$base" ] && [ ! -f "$OUT/$base.ok" ]; then
      need_why=$(cat "$OUT/$base.why" 2>/dev/null || echo "$base failed")
      return 2
    fi
  done
  return 0
}

# Run the queue, at most JOBS jobs at a time, always starting the first
# queued job whose needs are met
echo "formal: ${#queue_jobs[@]} jobs, $JOBS at a time"
while [ "${#queue_jobs[@]}" -gt 0 ]; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  picked=""
  for i in "${!queue_jobs[@]}"; do
    needs_met "${queue_needs[$i]}"
    case $? in
      0)
        picked=$i
        break
        ;;
      2)
        # Drop a job whose preparation failed, with a failing result
        name=${queue_names[$i]}
        part=${name#comp-}
        label=${title[${name%%_*}]:-${comp_title[${part%%_*}]:-$name}}
        task=${name#*_}
        not_run "$label" "${task%%_*}" "$name" "$need_why"
        echo "$need_why" >"$OUT/$name.why"
        touch "$OUT/$name.end"
        unset "queue_jobs[$i]" "queue_needs[$i]" "queue_names[$i]"
        ;;
    esac
  done
  if [ -n "$picked" ]; then
    echo "formal: starting ${queue_names[$picked]}"
    eval "${queue_jobs[$picked]}" &
    unset "queue_jobs[$picked]" "queue_needs[$picked]" "queue_names[$picked]"
  elif [ "${#queue_jobs[@]}" -gt 0 ]; then
    if [ "$(jobs -rp | wc -l)" -eq 0 ]; then
      echo "formal: no queued job can start: ${queue_names[*]}"
      for i in "${!queue_jobs[@]}"; do
        not_run "${queue_names[$i]}" queued "${queue_names[$i]}" "its preparation never ran"
      done
      break
    fi
    wait -n
  fi
done
wait

# A check from a start state whose cover task reaches nothing within the
# depth is undecided
for prop in snoop ends; do
  for seed in $(prop_seeds "$prop"); do
    if [ -f "$OUT/${prop}_bmc_$seed.pass" ] && [ -f "$OUT/${prop}_cover_$seed.result" ] &&
      ! [ -f "$OUT/${prop}_cover_$seed.pass" ]; then
      sed -i 's/ passed BMC to depth \([0-9]*\)/ undecided, passed BMC to depth \1, which its cover does not reach/' \
        "$OUT/${prop}_bmc_$seed.result"
      rm -f "$OUT/${prop}_bmc_$seed.pass"
    fi
  done
done

# Summarize; anything but a pass fails the run unless it is a listed
# known failure
echo
echo "formal results"
if ! compgen -G "$OUT/*.result" >/dev/null; then
  echo "formal: no check was selected"
  exit 1
fi
failed=0
for result in "$OUT"/*.result; do
  name=$(basename "$result" .result)
  prop=${name%%_*}
  task=${name#*_}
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

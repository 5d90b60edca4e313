#!/usr/bin/env bash
# Build every testbench a list needs, then run its tests in parallel.
# List lines: <build> unit <unit> <seed>   or   <build> top <test> <seed>
# A test named in dv/tests/known_failures.list is run and reported, but
# its failure does not fail the run.
set -u
list=${1:-dv/tests/tests.list}
known=dv/tests/known_failures.list
out=${OUT:-build}
cores=$(nproc)
jobs=${JOBS:-$cores}
[ "$jobs" -ge 1 ] 2> /dev/null || jobs=$cores

# Keep the logs and verdicts of each list in a folder of their own, so that
# runs of two lists in one build folder do not delete each other's results
key=$(basename "$list" .list)
logs="$out/logs/$key"
results="$out/results/$key"
mkdir -p "$logs" "$results"
export OUT=$out out logs results

is_known() { [ -f "$known" ] && grep -qxF "$1" <(sed 's/[[:space:]]*#.*//; s/[[:space:]]*$//' "$known"); }

# With REUSE_MUTANTS=1, run a unit test on the unmutated binary of make mutants when the sources
# that make mutants copied match these. Those binaries are built with --output-groups 0 -fno-dfg.
reuse_mutants=0
if [ "${REUSE_MUTANTS:-0}" = 1 ]; then
  snapshot="$out/mutants/source"
  if [ -d "$out/mutants/unmutated" ] && diff -rq rtl "$snapshot/rtl" > /dev/null 2>&1 \
     && diff -rq dv "$snapshot/dv" > /dev/null 2>&1 && cmp -s Makefile "$snapshot/Makefile"; then
    reuse_mutants=1
    echo "test: running unit tests on the unmutated binaries of make mutants where there is one"
  else
    echo "test: no unmutated binaries of make mutants that match the sources"
  fi
fi
export reuse_mutants

binary() {
  if [ "$2" = unit ] && [ "$reuse_mutants" = 1 ] && [ -x "$out/mutants/unmutated/unit_$3_$1/Vtb" ]; then
    echo "$out/mutants/unmutated/unit_$3_$1/Vtb"
  elif [ "$2" = unit ]; then
    echo "$out/unit_$3_$1/Vtb"
  else
    echo "$out/top_$1/Vtb"
  fi
}

# With REUSE_COVERAGE=1, take the verdict of a top-level test from the coverage run when the
# instrumented binary is up to date with the sources and the verdict is newer than it
reuse_builds=""
if [ "${REUSE_COVERAGE:-0}" = 1 ]; then
  for b in large small; do
    if [ -x "$out/cov_$b/Vtb" ] && make -q --no-print-directory BUILD="$b" OUT="$out" "$out/cov_$b/Vtb" 2> /dev/null; then
      reuse_builds="$reuse_builds $b"
    fi
  done
  echo "test: reusing the coverage run's top-level verdicts of:${reuse_builds:- no build}"
fi
export reuse_builds
reused() {
  local verdict="$out/cov_$1/results/$3_$4"
  [ "$2" = top ] && [[ " $reuse_builds " == *" $1 "* ]] || return 1
  # Building only, before the coverage run has given its verdicts
  [ "${BUILD_ONLY:-0}" = 1 ] && return 0
  [ -f "$verdict" ] && [ "$verdict" -nt "$out/cov_$1/Vtb" ]
}

# Read the list
mapfile -t tests < <(sed 's/#.*//' "$list" | awk 'NF == 4 {print $1, $2, $3, $4}')
if [ "${#tests[@]}" -eq 0 ]; then
  echo "test: no test in $list"
  echo "0 passed, 1 failed"
  exit 1
fi

# Refuse a second run of the same list in this folder
if [ "${BUILD_ONLY:-0}" != 1 ]; then
  exec 9> "$results.lock"
  if ! flock -n 9; then
    echo "test: another run of $key is using $results"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# Build each binary once, a few at a time, sharing the JOBS slots among them
mapfile -t builds < <(for t in "${tests[@]}"; do
  set -- $t
  target=$(binary "$1" "$2" "$3")
  reused "$@" || [[ $target == "$out/mutants/"* ]] || echo "$1 $target"
done | sort -u)
bjobs=$(( ${#builds[@]} < 4 ? ${#builds[@]} : 4 ))
[ "$bjobs" -gt "$jobs" ] && bjobs=$jobs
[ "$bjobs" -lt 1 ] && bjobs=1
vjobs=${VJOBS:-$(( jobs / bjobs > 0 ? jobs / bjobs : 1 ))}
echo "test: building ${#builds[@]} testbenches, $bjobs at a time with $vjobs compile jobs each"

# Lock each binary while it builds, because a run of another list in this
# folder may need the same one
build_one() {
  local build=$1 target=$2 log
  log="$out/logs/build_$(echo "$target" | tr '/' '_')"
  if flock "$log.lock" make --no-print-directory BUILD="$build" OUT="$out" VJOBS="$VJOBS" "$target" \
    > "$log.log" 2>&1; then
    echo "test: built $target"
  else
    echo "test: build of $target failed (log $log.log)"
    tail -5 "$log.log" | sed 's/^/  | /'
  fi
}
export -f build_one
export VJOBS=$vjobs
if [ "${#builds[@]}" -gt 0 ]; then
  printf '%s\n' "${builds[@]}" | xargs -P "$bjobs" -L 1 bash -c 'build_one "$@"' _
fi

# Stop here when only the testbenches were asked for
if [ "${BUILD_ONLY:-0}" = 1 ]; then
  missing=0
  for b in "${builds[@]+"${builds[@]}"}"; do
    set -- $b
    [ -x "$2" ] || missing=$((missing + 1))
  done
  echo "test: $(( ${#builds[@]} - missing )) of ${#builds[@]} testbenches built"
  [ "$missing" -eq 0 ]
  exit
fi

# Run each test with its own log and result file
run_one() {
  local build=$1 kind=$2 name=$3 seed=$4 target args log result start=$SECONDS
  target=$(binary "$build" "$kind" "$name")
  if [ "$kind" = unit ]; then
    args="+verilator+seed+$seed +verilator+rand+reset+2"
  else
    args="+TEST=$name +SEED=$seed +verilator+seed+$seed +verilator+rand+reset+2"
  fi
  log="$logs/${build}_${kind}_${name}_${seed}.log"
  if reused "$build" "$kind" "$name" "$seed"; then
    cp "$out/cov_$build/logs/${name}_${seed}.log" "$log" 2> /dev/null || echo "no coverage log" > "$log"
    result=$(cat "$out/cov_$build/results/${name}_${seed}")
    echo "$result" > "$results/${build}_${kind}_${name}_${seed}"
    echo "test: $result $build $kind $name $seed (coverage run)"
    return
  fi
  if [ ! -x "$target" ]; then
    echo "no binary $target" > "$log"
    result=FAIL
  elif timeout "${TEST_TIMEOUT:-900}" "$target" $args > "$log" 2>&1 && grep -q "^TEST PASSED" "$log" \
       && ! grep -qE "^%Error|Assertion failed|assertion .* failed" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "$result" > "$results/${build}_${kind}_${name}_${seed}"
  echo "test: $result $build $kind $name $seed ($(( SECONDS - start )) s)"
}
export -f run_one binary reused
rm -f "$results"/*
echo "test: running ${#tests[@]} tests, $jobs at a time"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Count in list order
pass=0
fail=0
kfail=0
failed=()
for t in "${tests[@]}"; do
  set -- $t
  result=$(cat "$results/$1_$2_$3_$4" 2>/dev/null || echo FAIL)
  if [ "$result" = PASS ]; then
    pass=$((pass + 1))
  elif is_known "$t"; then
    kfail=$((kfail + 1))
    echo "test: known failure $t (listed in the README known issues)"
  else
    fail=$((fail + 1))
    failed+=("$t")
  fi
done
for f in "${failed[@]+"${failed[@]}"}"; do
  set -- $f
  echo "test: failed: $f (log $logs/$1_$2_$3_$4.log)"
  tail -5 "$logs/$1_$2_$3_$4.log" 2>/dev/null | sed 's/^/  | /'
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]

#!/usr/bin/env bash
# Line and toggle coverage of the top-level suite of one build
set -u
build=${BUILD:-small}
out=${OUT:-build}
list=${TESTS:-dv/tests/tests.list}
jobs=${JOBS:-$(nproc)}
dir="$out/cov_$build"
start=$(date +%s)
mkdir -p "$dir/data" "$dir/logs"
rm -f "$dir"/data/*.dat

# Build the instrumented testbench
echo "coverage: building the $build top with line and toggle coverage"
if ! make --no-print-directory BUILD="$build" OUT="$out" VJOBS="${VJOBS:-0}" \
     "$dir/Vtb" > "$dir/build.log" 2>&1; then
  tail -20 "$dir/build.log"
  echo "coverage: build failed"
  exit 1
fi

# Run every top-level test of the build
mapfile -t tests < <(sed 's/#.*//' "$list" | awk -v b="$build" 'NF == 4 && $1 == b && $2 == "top" {print $3, $4}')
echo "coverage: running ${#tests[@]} tests, $jobs at a time"
run_one() {
  local name=$1 seed=$2 log result
  log="$dir/logs/${name}_${seed}.log"
  if timeout "${TEST_TIMEOUT:-1800}" "$dir/Vtb" +TEST="$name" +SEED="$seed" \
       +verilator+seed+"$seed" +verilator+rand+reset+2 \
       +verilator+coverage+file+"$dir/data/${name//[:\/]/_}_${seed}.dat" > "$log" 2>&1 \
     && grep -q "^TEST PASSED" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "coverage: $result $name $seed"
}
export -f run_one
export dir
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Merge and report by module
verilator_coverage --write "$dir/merged.dat" "$dir"/data/*.dat > /dev/null || exit 1
python3 scripts/coverage_report.py "$dir/merged.dat" "$dir/report.txt" || exit 1
echo "coverage: report in $dir/report.txt, holes in $dir/holes.txt"
echo "coverage: $(( ($(date +%s) - start) / 60 )) minutes"

#!/usr/bin/env bash
# Line and toggle coverage of the top-level suite of one build, and its cover points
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
  local bin=$1 logs=$2 data=$3 name=$4 seed=$5 log result
  log="$logs/${name}_${seed}.log"
  if timeout "${TEST_TIMEOUT:-1800}" "$bin" +TEST="$name" +SEED="$seed" \
       +verilator+seed+"$seed" +verilator+rand+reset+2 \
       +verilator+coverage+file+"$data/${name//[:\/]/_}_${seed}.dat" > "$log" 2>&1 \
     && grep -q "^TEST PASSED" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "coverage: $result $name $seed"
}
export -f run_one
export dir
printf '%s\n' "${tests[@]}" | sed "s|^|$dir/Vtb $dir/logs $dir/data |" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Merge and report by module
status=0
verilator_coverage --write "$dir/merged.dat" "$dir"/data/*.dat > /dev/null || exit 1
python3 scripts/coverage_report.py "$dir/merged.dat" "$dir/report.txt" || status=1
echo "coverage: report in $dir/report.txt, holes in $dir/holes.txt"

# Run the large-build tests that reach the cover points of its sharer format
large=dv/coverage/cover_large.list
runs=(--run "$build:$list:$dir/logs")
if [ "$build" = small ]; then
  echo "coverage: building the large top for its own cover points"
  if ! make --no-print-directory BUILD=large OUT="$out" VJOBS="${VJOBS:-0}" \
       "$out/top_large/Vtb" > "$dir/build_large.log" 2>&1; then
    tail -20 "$dir/build_large.log"
    echo "coverage: large build failed"
    exit 1
  fi
  mkdir -p "$dir/logs_large" "$dir/data_large"
  rm -f "$dir"/logs_large/*.log
  sed 's/#.*//' "$large" | awk 'NF == 2' \
    | sed "s|^|$out/top_large/Vtb $dir/logs_large $dir/data_large |" \
    | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
  runs+=(--run "large:$large:$dir/logs_large")
fi

# Merge the cover points of the test plan
echo "coverage: merging the test plan's cover points"
python3 scripts/cover_points.py "${runs[@]}" --report "$dir/cover_points.txt" || status=1
echo "coverage: cover points in $dir/cover_points.txt"
echo "coverage: $(( ($(date +%s) - start) / 60 )) minutes"
exit $status

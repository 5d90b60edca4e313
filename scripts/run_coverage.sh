#!/usr/bin/env bash
# Design coverage and cover points of the top-level suite
set -u
out=${OUT:-build}
list=${TESTS:-dv/tests/tests.list}
jobs=${JOBS:-$(nproc)}
builds=${COVERAGE_BUILDS:-small large}
start=$(date +%s)
status=0

# Build the instrumented testbenches at once, sharing the cores, and mark
# each one's end so that its tests can start and other steps can wait for it
cores=$(nproc)
nbuilds=$(echo $builds | wc -w)
vjobs=${VJOBS:-$(( cores / nbuilds > 0 ? cores / nbuilds : 1 ))}
build_one() {
  local build=$1 dir="$OUT/cov_$1" start=$SECONDS
  if make --no-print-directory BUILD="$build" OUT="$OUT" VJOBS="$vjobs" \
       "$dir/Vtb" > "$dir/build.log" 2>&1; then
    echo "coverage: built the $build top with line and toggle coverage ($(( SECONDS - start )) s)"
    touch "$dir/build.ok"
  else
    tail -20 "$dir/build.log"
    echo "coverage: build of the $build top failed"
  fi
  touch "$dir/build.end"
}
export OUT=$out vjobs
for build in $builds; do
  mkdir -p "$out/cov_$build/data" "$out/cov_$build/logs" "$out/cov_$build/results"
  rm -f "$out/cov_$build"/data/*.dat "$out/cov_$build"/logs/*.log "$out/cov_$build"/results/* \
    "$out/cov_$build"/build.ok "$out/cov_$build"/build.end
done
echo "coverage: building the instrumented top of $builds, $vjobs compile jobs each"
for build in $builds; do
  build_one "$build" &
done

# Run every top-level test of the builds. Each verdict uses the rule of
# scripts/run_tests.sh, so that make test can take it over (REUSE_COVERAGE=1).
run_one() {
  local build=$1 name=$2 seed=$3 dir="$OUT/cov_$1" log result start=$SECONDS
  log="$dir/logs/${name}_${seed}.log"
  if timeout "${TEST_TIMEOUT:-1800}" "$dir/Vtb" +TEST="$name" +SEED="$seed" \
       +verilator+seed+"$seed" +verilator+rand+reset+2 \
       +verilator+coverage+file+"$dir/data/${name//[:\/]/_}_${seed}.dat" > "$log" 2>&1 \
     && grep -q "^TEST PASSED" "$log" \
     && ! grep -qE "^%Error|Assertion failed|assertion .* failed" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "$result" > "$dir/results/${name}_${seed}"
  echo "coverage: $result $build $name $seed ($(( SECONDS - start )) s)"
}

# Order the tests: those of dv/coverage/long_tests.list first, in its order,
# then the large build's, then the rest
mapfile -t tests < <(
  {
    sed 's/#.*//' dv/coverage/long_tests.list | awk 'NF == 4 && $2 == "top" {print 0, $1, $3, $4}'
    for build in $builds; do
      sed 's/#.*//' "$list" | awk -v b="$build" 'NF == 4 && $1 == b && $2 == "top" {print (b == "large" ? 1 : 2), $1, $3, $4}'
    done
  } | sort -s -n -k1,1 |
    awk -v builds=" $builds " 'index(builds, " " $2 " ") && !seen[$2 " " $3 " " $4]++ {print $2, $3, $4}' |
    while read -r build name seed; do
      grep -qE "^[[:space:]]*$build[[:space:]]+top[[:space:]]+$name[[:space:]]+$seed([[:space:]]|#|$)" "$list" &&
        echo "$build $name $seed"
    done
)
echo "coverage: running ${#tests[@]} tests, $jobs at a time, each once its build is done"

# Start each test once its build has ended, leaving the compile jobs of a
# build still running their cores
pending=("${tests[@]}")
while [ "${#pending[@]}" -gt 0 ]; do
  running_builds=0
  for build in $builds; do
    [ -f "$out/cov_$build/build.end" ] || running_builds=$((running_builds + 1))
  done
  slots=$(( jobs - running_builds * vjobs ))
  [ "$slots" -lt 1 ] && slots=1
  if [ "$(jobs -rp | wc -l)" -ge $(( slots + running_builds )) ]; then
    wait -n
    continue
  fi
  picked=""
  for i in "${!pending[@]}"; do
    read -r build name seed <<< "${pending[$i]}"
    if [ -f "$out/cov_$build/build.end" ]; then
      picked=$i
      break
    fi
  done
  if [ -z "$picked" ]; then
    if [ "$(jobs -rp | wc -l)" -eq 0 ]; then
      echo "coverage: a build ended without a result"
      exit 1
    fi
    wait -n
    continue
  fi
  if [ ! -f "$out/cov_$build/build.ok" ]; then
    echo "coverage: no $build binary"
    wait
    exit 1
  fi
  run_one $build $name $seed &
  unset "pending[$picked]"
done
wait

# Merge and report by module, each build on its own and both together
runs=()
for build in $builds; do
  dir="$out/cov_$build"
  verilator_coverage --write "$dir/merged.dat" "$dir"/data/*.dat > /dev/null || exit 1
  echo "coverage: $build build"
  python3 scripts/coverage_report.py "$dir/merged.dat" "$dir/report.txt" || status=1
  echo "coverage: report in $dir/report.txt, holes in $dir/holes.txt"
  runs+=(--run "$build:$list:$dir/logs")
done
if [ "$(echo $builds | wc -w)" -gt 1 ]; then
  mkdir -p "$out/cov_merged"
  verilator_coverage --write "$out/cov_merged/merged.dat" \
    $(for build in $builds; do echo "$out/cov_$build/merged.dat"; done) > /dev/null || exit 1
  echo "coverage: builds merged"
  python3 scripts/coverage_report.py "$out/cov_merged/merged.dat" "$out/cov_merged/report.txt" || status=1
fi

# The sharer format bins need the large build, so run its cover list when it was left out
case " $builds " in
  *" large "*) ;;
  *)
    echo "coverage: building the large top for its own cover points"
    dir="$out/cov_small"
    if ! make --no-print-directory BUILD=large OUT="$out" VJOBS="${VJOBS:-0}" \
         "$out/top_large/Vtb" > "$dir/build_large.log" 2>&1; then
      tail -20 "$dir/build_large.log"
      echo "coverage: large build failed"
      exit 1
    fi
    mkdir -p "$dir/logs_large"
    rm -f "$dir"/logs_large/*.log
    while read -r name seed; do
      if "$out/top_large/Vtb" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
           +verilator+rand+reset+2 > "$dir/logs_large/${name}_${seed}.log" 2>&1; then
        echo "coverage: ran large $name $seed"
      else
        echo "coverage: large $name $seed failed"
      fi
    done < <(sed 's/#.*//' dv/coverage/cover_large.list | awk 'NF == 2')
    runs+=(--run "large:dv/coverage/cover_large.list:$dir/logs_large")
    ;;
esac

# Merge the cover points of the test plan
echo "coverage: merging the test plan's cover points"
first=${builds%% *}
python3 scripts/cover_points.py "${runs[@]}" --report "$out/cov_$first/cover_points.txt" || status=1
echo "coverage: cover points in $out/cov_$first/cover_points.txt"
echo "coverage: $(( ($(date +%s) - start) / 60 )) minutes"
exit $status

#!/usr/bin/env bash
# Run every test in a list and report each as it finishes.
# List lines: <build> unit <unit> <seed>   or   <build> top <test> <seed>
# A test named in dv/tests/known_failures.list is run and reported, but
# its failure does not fail the run.
set -u
list=${1:-dv/tests/tests.list}
known=dv/tests/known_failures.list
out=${OUT:-build}
mkdir -p "$out/logs"
pass=0
fail=0
kfail=0
failed=()
is_known() { [ -f "$known" ] && grep -qxF "$1" <(sed 's/[[:space:]]*#.*//' "$known"); }

while read -r build kind name seed; do
  case "$build" in ''|'#'*) continue ;; esac
  id="$build $kind $name $seed"
  if [ "$kind" = unit ]; then
    target="$out/unit_${name}_${build}/Vtb"
    args="+verilator+seed+$seed +verilator+rand+reset+2"
  else
    target="$out/top_${build}/Vtb"
    args="+TEST=$name +SEED=$seed +verilator+seed+$seed +verilator+rand+reset+2"
  fi
  log="$out/logs/${build}_${kind}_${name}_${seed}.log"
  if ! make --no-print-directory BUILD="$build" OUT="$out" "$target" > "$log.build" 2>&1; then
    result=FAIL
    cat "$log.build" > "$log"
  elif timeout 600 "$target" $args > "$log" 2>&1 && grep -q "^TEST PASSED" "$log" \
       && ! grep -qE "^%Error|Assertion failed|assertion .* failed" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  if [ "$result" = PASS ]; then
    pass=$((pass + 1))
    echo "test: PASS $id"
  elif is_known "$id"; then
    kfail=$((kfail + 1))
    echo "test: FAIL $id (known issue, see README)"
  else
    fail=$((fail + 1))
    failed+=("$id")
    echo "test: FAIL $id (log $log)"
    tail -5 "$log" | sed 's/^/  | /'
  fi
done < "$list"

[ "$kfail" -gt 0 ] && echo "test: $kfail known failures, listed in the README known issues"
for f in "${failed[@]+"${failed[@]}"}"; do echo "test: failed: $f"; done
if [ $((pass + fail + kfail)) -eq 0 ]; then
  echo "test: no test ran"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]

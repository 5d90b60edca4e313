#!/usr/bin/env bash
# Build and check the protocol models with rumur
set -u

cd "$(dirname "$0")/.."
out=${OUT:-build}/model
threads=${THREADS:-3}
limit=${LIMIT:-300}
mkdir -p "$out"
export TMPDIR=/tmp

# Install the model checker
if ! command -v rumur >/dev/null; then
  echo "model: installing rumur"
  { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur >/dev/null; } || {
    echo "model: rumur could not be installed"
    exit 1
  }
fi

fail=0
results=()

# Check one model variant; extra arguments are sed edits of its text. A
# variant named after a design review row puts its fault back and must fail.
check() {
  local name=$1 src=$2 start rc states line
  shift 2
  echo "model: $name"
  if [ $# -gt 0 ]; then sed "$@" "$src" >"$out/$name.m"; else cp "$src" "$out/$name.m"; fi
  if ! rumur --quiet --pack-state off --threads "$threads" "$out/$name.m" -o "$out/$name.c" ||
    ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    results+=("$(printf '%-14s did not build' "$name")")
    fail=1
    return
  fi
  start=$SECONDS
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1)
  if [[ $name == fault_* ]]; then
    if [ "$rc" -ne 124 ] && grep -q "error trace for" "$out/$name.log"; then
      line="fault found as expected: $(grep -A2 'error trace for' "$out/$name.log" | sed -n '3s/^[[:space:]]*//p' | sed 's/^.*: //')"
    else
      line="FAILED, the fault was not found"
      fail=1
    fi
  elif [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log" && [ "${states:-0}" != "0 states" ] && [ -n "$states" ]; then
    line="passed, $states in $((SECONDS - start)) s"
  elif [ "$rc" -eq 124 ]; then
    line="undecided, stopped by the $limit s limit after ${states:-0 states}"
    fail=1
  else
    line="FAILED, see $out/$name.log"
    grep -A3 "error trace for" "$out/$name.log" | head -4
    fail=1
  fi
  echo "model: $name $line"
  results+=("$(printf '%-14s %s' "$name" "$line")")
}

# Three caching agents on one line, two on two colliding lines, two with the
# I/O agent on one line and one with the I/O agent on two lines. Cover
# points of features that a variant leaves out are removed from it.
p=model/shn_protocol.m
no_evict=(-e '/-- evict$/d')
no_io=(-e 's/^  IoOn: true;/  IoOn: false;/' -e '/-- io$/d')
no_third=(-e '/-- agents3$/d')
one_line=(-e 's/^  NumAddr: 2;/  NumAddr: 1;/' "${no_evict[@]}")
check proto_ag3 $p "${one_line[@]}" "${no_io[@]}"
check proto_ag2 $p -e 's/^  NumAg: 3;/  NumAg: 2;/' "${no_third[@]}" "${no_io[@]}"
check proto_io $p -e 's/^  NumAg: 3;/  NumAg: 2;/' "${one_line[@]}" "${no_third[@]}"
check proto_io_evict $p -e 's/^  NumAg: 3;/  NumAg: 1;/' -e '/-- agents[23]$/d'
check sf_pipeline model/shn_sf_pipeline.m

# Put back each fault that a model found, which its model must catch
check fault_m1 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  if isAg & allocates(t.op) then$/  if isAg then/'
check fault_m2 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  t.ackOwed := w.k = WAg & allocates(o);$/  t.ackOwed := false;/'
check fault_m3 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  if t.owesRsp & t.acks = 0 & (!t.dreq | t.din) & /  if t.owesRsp \& t.acks = 0 \& /'
check fault_p1 model/shn_sf_pipeline.m -e 's/^  WakeOnLevel: 1;/  WakeOnLevel: 0;/'

echo
echo "model results"
printf '%s\n' "${results[@]}"
exit $fail

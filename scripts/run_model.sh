#!/usr/bin/env bash
# Build and check the protocol models with rumur
set -u

cd "$(dirname "$0")/.."
out=${OUT:-build}/model
jobs=${JOBS:-2}
threads=${THREADS:-1}
limit=${LIMIT:-300}
mkdir -p "$out"
rm -f "$out"/*.result
export TMPDIR=/tmp

# Install the model checker
if ! command -v rumur >/dev/null; then
  echo "model: installing rumur"
  { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur >/dev/null; } || {
    echo "model: rumur could not be installed"
    exit 1
  }
fi

# Check one model variant; extra arguments are sed edits of its text. A
# variant named after a design review row puts its fault back and must fail.
check() {
  local name=$1 src=$2 start rc states line
  shift 2
  echo "model: $name"
  if [ $# -gt 0 ]; then sed "$@" "$src" >"$out/$name.m"; else cp "$src" "$out/$name.m"; fi
  if ! rumur --quiet --pack-state off --threads "$threads" "$out/$name.m" -o "$out/$name.c" ||
    ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    printf '%-16s did not build\n' "$name" >"$out/$name.result"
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
    fi
  elif [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log" && [ "${states:-0}" != "0 states" ] && [ -n "$states" ]; then
    line="passed, $states in $((SECONDS - start)) s"
  elif [ "$rc" -eq 124 ]; then
    line="undecided, stopped by the $limit s limit after ${states:-0 states}"
  else
    line="FAILED, see $out/$name.log"
  fi
  echo "model: $name $line"
  printf '%-16s %s\n' "$name" "$line" >"$out/$name.result"
}

# Run a check in the background, at most jobs at a time
started=0
start_check() {
  started=$((started + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  check "$@" &
}

# Three caching agents on one line, two on two colliding lines, two with the
# I/O agent on one line and one with the I/O agent on two lines. Cover
# points of features that a variant leaves out are removed from it.
p=model/shn_protocol.m
no_evict=(-e '/-- evict$/d')
no_io=(-e 's/^  IoOn: true;/  IoOn: false;/' -e '/-- io$/d')
no_third=(-e '/-- agents3$/d')
one_line=(-e 's/^  NumAddr: 2;/  NumAddr: 1;/' "${no_evict[@]}")
start_check proto_ag3 $p "${one_line[@]}" "${no_io[@]}"
start_check proto_ag2 $p -e 's/^  NumAg: 3;/  NumAg: 2;/' "${no_third[@]}" "${no_io[@]}"
start_check proto_io $p -e 's/^  NumAg: 3;/  NumAg: 2;/' "${one_line[@]}" "${no_third[@]}"
start_check proto_io_evict $p -e 's/^  NumAg: 3;/  NumAg: 1;/' -e '/-- agents[23]$/d'
start_check sf_pipeline model/shn_sf_pipeline.m -e '/-- stall$/d'
start_check sf_pipeline_wq1 model/shn_sf_pipeline.m -e 's/^  WqDepth: 2;/  WqDepth: 1;/' -e '/-- second$/d' -e '/-- queueread$/d'

# Ingress retries and grants. Each variant keeps the cover points of the
# pools and classes it has.
g=model/shn_grant.m
one_class=(-e '/-- classes2$/d')
one_shared=(-e '/-- shared2$/d')
start_check grant_ag6 $g -e 's/^  NumAg: 3;/  NumAg: 6;/' -e 's/^  BufDepth: 2;/  BufDepth: 4;/' \
  -e 's/^  MaxNoRetry: 1;/  MaxNoRetry: 2;/' "${one_class[@]}" "${one_shared[@]}"
start_check grant_slots2 $g -e 's/^  NumAg: 3;/  NumAg: 2;/' -e 's/^  NumSlot: 1;/  NumSlot: 2;/' \
  -e 's/^  BufDepth: 2;/  BufDepth: 3;/' -e 's/^  MaxNoRetry: 1;/  MaxNoRetry: 2;/' "${one_class[@]}" "${one_shared[@]}"
start_check grant_shared2 $g -e 's/^  NumAg: 3;/  NumAg: 5;/' -e 's/^  NumShared: 1;/  NumShared: 2;/' \
  -e 's/^  BufDepth: 2;/  BufDepth: 3;/' -e 's/^  MaxNoRetry: 1;/  MaxNoRetry: 2;/' "${one_class[@]}"
start_check grant_classes2 $g -e 's/^  NumClass: 1;/  NumClass: 2;/' -e 's/^  BufDepth: 2;/  BufDepth: 3;/' \
  -e 's/^  MaxNoRetry: 1;/  MaxNoRetry: 2;/' "${one_shared[@]}"

# Put back each fault that a model found, which its model must catch
start_check fault_m1 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  if isAg & allocates(t.op) then$/  if isAg then/'
start_check fault_m2 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  t.ackOwed := w.k = WAg & allocates(o);$/  t.ackOwed := false;/'
start_check fault_m3 $p "${one_line[@]}" "${no_io[@]}" -e 's/^  if t.owesRsp & t.acks = 0 & (!t.dreq | t.din) & /  if t.owesRsp \& t.acks = 0 \& /'
start_check fault_p1 model/shn_sf_pipeline.m -e '/-- stall$/d' -e 's/^  WakeOnLevel: 1;/  WakeOnLevel: 0;/'

# The bound grant, and a request that is never retried waiting for an
# available tracker, must each deadlock with three agents
start_check fault_grant_bind $g -e 's/^  CountedGrants: true;/  CountedGrants: false;/' -e 's/^  BufDepth: 2;/  BufDepth: 1;/'
start_check fault_grant_wait $g -e 's/^  NoRetryOverPromise: true;/  NoRetryOverPromise: false;/' -e 's/^  BufDepth: 2;/  BufDepth: 1;/'

wait

# Summarize; anything but a pass or an expected fault fails the run
echo
echo "model results"
cat "$out"/*.result
if [ "$(cat "$out"/*.result | wc -l)" -ne "$started" ]; then
  echo "model: $started checks started, but not every one reported"
  exit 1
fi
if grep -qv -e ' passed, ' -e ' fault found as expected' "$out"/*.result; then
  echo "model: not every check passed"
  exit 1
fi

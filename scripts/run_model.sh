#!/usr/bin/env bash
# Build and check the protocol models with rumur
set -u
out=${OUT:-build}/model
mkdir -p "$out"
export TMPDIR=/tmp

# install the model checker
if ! command -v rumur > /dev/null; then
  echo "model: installing rumur"
  apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur > /dev/null || {
    echo "model: rumur could not be installed"; exit 1; }
fi

fail=0
# check one model variant; extra arguments are sed edits of its constants
check() {
  local name=$1 src=$2
  shift 2
  echo "model: $name"
  sed "$@" "$src" > "$out/$name.m"
  if ! rumur --quiet "$out/$name.m" -o "$out/$name.c" \
     || ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "model: $name did not build"; fail=1; return
  fi
  local start=$SECONDS
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  local rc=$?
  local states
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1)
  if [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "model: $name passed, $states in $((SECONDS - start)) s"
  elif [ "$rc" -eq 124 ]; then
    echo "model: $name timed out after 300 s ($states so far)"; fail=1
  else
    echo "model: $name FAILED (log $out/$name.log)"
    grep -A3 "error trace for" "$out/$name.log" | head -4
    fail=1
  fi
}

# three caching agents with one I/O slot, then two with the ordered I/O pair
check protocol_3ag model/shn_protocol.m -e 's/^  NumIo: 2;/  NumIo: 1;/'
check protocol_io2 model/shn_protocol.m -e 's/^  NumAg: 3;/  NumAg: 2;/' -e 's/^  Line1Alone: true;/  Line1Alone: false;/'
if [ -f model/shn_sf_pipeline.m ]; then
  check sf_pipeline model/shn_sf_pipeline.m
else
  echo "model: sf_pipeline missing"; fail=1
fi
exit $fail

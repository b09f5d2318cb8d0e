#!/usr/bin/env bash
# Murphi model run

set -u -o pipefail

usage() {
  echo "usage: $0 --name NAME --expect pass|MESSAGE [--deadlock MODE] [--threads N] [--build DIR] [CONST=VALUE ...] MODEL.m" >&2
  exit 2
}

name=""
expect=""
deadlock="stuttering"
build="${MODEL_BUILD:-build/model}"
threads="${MODEL_THREADS:-2}"
limit="${MODEL_TIME_LIMIT:-300}"
rumur="${RUMUR:-rumur}"
cc="${MODEL_CC:-cc}"
overrides=()
source=""

# Parse arguments
while [ $# -gt 0 ]; do
  case "$1" in
    --name) name="$2"; shift 2 ;;
    --expect) expect="$2"; shift 2 ;;
    --deadlock) deadlock="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --build) build="$2"; shift 2 ;;
    *=*) overrides+=("$1"); shift ;;
    *.m) source="$1"; shift ;;
    *) usage ;;
  esac
done
[ -n "$name" ] && [ -n "$expect" ] && [ -n "$source" ] || usage
[ -f "$source" ] || { echo "model: $name: missing $source" >&2; exit 1; }
command -v "$rumur" > /dev/null || { echo "model: $name: $rumur not found" >&2; exit 1; }

mkdir -p "$build"
model="$build/$name.m"
log="$build/$name.log"

# Apply constant overrides and check that each one matched
cp "$source" "$model"
for pair in "${overrides[@]}"; do
  const="${pair%%=*}"
  value="${pair#*=}"
  if ! grep -q "^  $const : .*;" "$model"; then
    echo "model: $name: constant $const not found in $source" >&2
    exit 1
  fi
  sed -i "s/^  $const : .*;/  $const : $value;/" "$model"
  grep -q "^  $const : $value;" "$model" || { echo "model: $name: cannot set $const" >&2; exit 1; }
  echo "model: $name: $const = $value"
done

# Generate and compile the checker
echo "model: $name: generating checker"
"$rumur" --quiet --threads "$threads" --deadlock-detection "$deadlock" \
  --colour off --output "$build/$name.c" "$model" || exit 1
echo "model: $name: compiling"
"$cc" -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || exit 1

# Run with the time limit, keeping the full output in the log
echo "model: $name: running (limit ${limit} s)"
start=$(date +%s)
timeout "$limit" stdbuf -oL "$build/$name" > "$log" 2>&1 &
pid=$!
ticks=0
while kill -0 "$pid" 2> /dev/null; do
  sleep 1
  ticks=$(( ticks + 1 ))
  if [ $(( ticks % 15 )) -eq 0 ] && kill -0 "$pid" 2> /dev/null; then
    progress=$(grep -E "states explored|liveness constraints" "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
    echo "model: $name: $(( $(date +%s) - start )) s, ${progress:-starting}"
  fi
done
wait "$pid"
status=$?
elapsed=$(( $(date +%s) - start ))

# Judge the result
summary=$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
grep -E "cover \".*\" (hit|not hit)" "$log" | sed "s/^[[:space:]]*/model: $name: /"
if [ "$status" -eq 124 ]; then
  echo "model: $name: FAIL, time limit of ${limit} s reached (log $log)"
  exit 1
fi
if [ -z "$summary" ]; then
  echo "model: $name: FAIL, no state count in the output (status $status, log $log)"
  exit 1
fi
if [ "$expect" = "pass" ]; then
  if [ "$status" -ne 0 ] || ! grep -q "No error found." "$log"; then
    grep -E "failed|violated|Assertion|error|not hit|deadlock" "$log" | head -n 5 | sed "s/^[[:space:]]*/model: $name: /"
    echo "model: $name: FAIL (status $status, log $log)"
    exit 1
  fi
  echo "model: $name: PASS, $summary (${elapsed} s wall)"
else
  if [ "$status" -eq 0 ] || ! grep -qF "$expect" "$log"; then
    grep -E "failed|violated|Assertion|error" "$log" | head -n 5 | sed "s/^[[:space:]]*/model: $name: /"
    echo "model: $name: FAIL, expected the failure \"$expect\" (status $status, log $log)"
    exit 1
  fi
  echo "model: $name: PASS, counterexample found as expected (\"$expect\"), $summary (${elapsed} s wall)"
fi

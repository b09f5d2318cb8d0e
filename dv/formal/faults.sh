#!/usr/bin/env bash
# Require a unit proof to fail on each planted fault
set -u

usage="usage: faults.sh NAME SBY_FILE WORK_DIR TIMEOUT_S FAULT_TABLE"
if [ $# -ne 5 ]; then
  echo "$usage" >&2
  exit 2
fi
name=$1
sby_file=$2
work=$3
limit=$4
table=$5
sby=${SBY:-sby}
python=${PYTHON:-python3}
here=$(dirname "$0")

faults=$("$python" "$here/plant_fault.py" "$table" --list) || exit 1
mkdir -p "$work/faults"
failed=0
for fault in $faults; do
  dir=$work/faults/$fault
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "formal: fault $fault, work folder $dir"

  # Plant the fault in a copy and point the proof at it
  source=$("$python" "$here/plant_fault.py" "$table" "$fault" "$dir" | sed -n 's/^source //p')
  if [ -z "$source" ]; then
    echo "TEST formal.${name}_fault.$fault FAIL fault could not be planted"
    failed=1
    continue
  fi
  sed "s|^$source\$|$dir/$(basename "$source")|" "$sby_file" > "$dir/rdl_$name.sby"

  # Run the proof and judge its outcome
  timeout "$limit" "$sby" -f --prefix "$dir/run" "$dir/rdl_$name.sby" prove > "$dir/fault.log" 2>&1
  code=$?
  status=$(cut -d' ' -f1 "$dir/run_prove/status" 2>/dev/null)
  grep -E "failed assertion|summary: engine" "$dir/fault.log" | sed 's/^.*\] //'
  if [ "$code" -eq 124 ]; then
    echo "TEST formal.${name}_fault.$fault FAIL timed out without a counterexample"
    failed=1
  elif [ "$status" = FAIL ] && grep -q "returned FAIL for basecase" "$dir/fault.log"; then
    echo "TEST formal.${name}_fault.$fault PASS counterexample from reset"
  elif [ "$status" = UNKNOWN ] && grep -q "returned FAIL for induction" "$dir/fault.log"; then
    echo "TEST formal.${name}_fault.$fault PASS induction no longer closes"
  else
    echo "TEST formal.${name}_fault.$fault FAIL status ${status:-missing}, see $dir/fault.log"
    failed=1
  fi
done
[ "$failed" -eq 0 ]

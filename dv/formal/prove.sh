#!/usr/bin/env bash
# Run one unit proof and its covers
set -u

usage="usage: prove.sh NAME SBY_FILE WORK_DIR TIMEOUT_S"
if [ $# -ne 4 ]; then
  echo "$usage" >&2
  exit 2
fi
name=$1
sby_file=$2
work=$3
limit=$4
sby=${SBY:-sby}

mkdir -p "$work"
rm -rf "$work/rdl_${name}_prove" "$work/rdl_${name}_cover"

# Prove by k-induction, then reach the covers
reason=""
for task in prove cover; do
  log=$work/$task.log
  echo "formal: rdl_$name $task, log $log"
  timeout "$limit" "$sby" -f --prefix "$work/rdl_$name" "$sby_file" "$task" > "$log" 2>&1
  code=$?
  status=$(cut -d' ' -f1 "$work/rdl_${name}_$task/status" 2>/dev/null)
  grep -E "Assert failed|Unreached|summary: +(engine|successful|reached|unreached)" "$log" | sed 's/^.*\] //'
  if [ "$code" -eq 124 ]; then
    reason="$task timed out after $limit s, see $log"
    break
  fi
  if [ "$status" != PASS ]; then
    reason="$task status ${status:-missing}, see $log"
    break
  fi
  if [ "$task" = prove ] && ! grep -q "successful proof by k-induction" "$log"; then
    reason="prove passed without k-induction, see $log"
    break
  fi
done

# Report one result
if [ -z "$reason" ]; then
  echo "TEST formal.$name PASS"
else
  echo "TEST formal.$name FAIL $reason"
  exit 1
fi

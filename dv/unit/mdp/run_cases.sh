#!/usr/bin/env bash
# Predictor case runner
set -u

binary=$1
log_dir=$2
cases=$3

passed=0
failed=0
for entry in $cases; do
  case_name=${entry%%:*}
  seed=${entry##*:}
  log="$log_dir/$case_name.log"
  echo "mdp: running $case_name with seed $seed"
  timeout 60 ${COVERAGE_RUN:-} "$binary" +case="$case_name" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    >"$log" 2>&1
  status=$?
  results=$(grep -c "^TEST mdp\.$case_name " "$log")
  if [ "$status" -eq 0 ] && [ "$results" -eq 1 ] && grep -q "^TEST mdp\.$case_name PASS$" "$log"; then
    passed=$((passed + 1))
    grep "^TEST mdp\.$case_name " "$log"
  else
    failed=$((failed + 1))
    reason=$(grep "^TEST mdp\.$case_name FAIL" "$log" | head -n 1 | sed "s/^TEST mdp\.$case_name FAIL //")
    [ -z "$reason" ] && reason="no single result line, exit status $status, see $log"
    echo "TEST mdp.$case_name FAIL $reason"
    grep -E "^mismatch|Assertion|%Error" "$log" | head -n 5
  fi
done

echo "mdp: $passed passed, $failed failed"
[ "$failed" -eq 0 ]

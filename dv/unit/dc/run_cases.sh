#!/usr/bin/env bash
# Data cache case runner
set -u

binary=$1
log_dir=$2
cases=$3
seeds=$4

passed=0
failed=0
for case_name in $cases; do
  for seed in $seeds; do
    log="$log_dir/${case_name}_seed${seed}.log"
    echo "running dc.$case_name seed $seed"
    ${COVERAGE_RUN:-} "$binary" +case="$case_name" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
    status=$?
    results=$(grep -c "^TEST dc\.$case_name " "$log")
    if [ "$status" -eq 0 ] && [ "$results" -eq 1 ] && grep -q "^TEST dc\.$case_name PASS$" "$log"; then
      passed=$((passed + 1))
      echo "TEST dc.$case_name.seed$seed PASS"
    else
      failed=$((failed + 1))
      reason=$(grep "^TEST dc\.$case_name FAIL" "$log" | head -1)
      [ -z "$reason" ] && reason="no result line (exit status $status), see $log"
      echo "TEST dc.$case_name.seed$seed FAIL $reason"
      tail -5 "$log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

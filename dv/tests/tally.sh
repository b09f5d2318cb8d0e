#!/bin/sh
# Count results of a top-level run
logs=$1
shift
pass=0
fail=0
for name in $(cat "$@" | grep -v '^#' | awk 'NF { print $1 }'); do
  if grep -q "^TEST top\.$name PASS" "$logs/$name.log" 2>/dev/null; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
echo "top: $pass passed, $fail failed"
[ "$fail" -eq 0 ]

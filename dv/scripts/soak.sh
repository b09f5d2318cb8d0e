#!/bin/sh
# Seed sweep of the top-level random tests
set -u

# Run one line and print its result
run_one() {
  test=$1
  seed=$2
  variant=$3
  out=$SOAK_OUT
  bin=$SOAK_BIN
  limit=$SOAK_TIMEOUT
  log=$out/logs/$test.$seed.$variant.log
  case $variant in
    plain) extra="" ;;
    randinit) extra="+verilator+rand+reset+2 +verilator+seed+$seed" ;;
    *) echo "FAIL $test $seed $variant unknown variant"; return ;;
  esac
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$limit" "$bin" "$test" --seed "$seed" $extra > "$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  line=$(grep -m 1 "^TEST top\.$test " "$log")
  case $line in
    "TEST top.$test PASS")
      echo "PASS $test $seed $variant ${seconds}s"
      ;;
    "TEST top.$test FAIL"*)
      echo "FAIL $test $seed $variant ${seconds}s ${line#"TEST top.$test FAIL "} | $bin $test --seed $seed $extra"
      ;;
    *)
      if [ "$status" -eq 124 ]; then reason="time-out after $limit s"; else reason="no result line, exit status $status"; fi
      echo "FAIL $test $seed $variant ${seconds}s $reason | $bin $test --seed $seed $extra"
      ;;
  esac
}

if [ "${1:-}" = --one ]; then
  shift
  run_one "$@"
  exit 0
fi

bin=${1:?usage: soak.sh BIN OUTDIR [TEST...]}
out=${2:?usage: soak.sh BIN OUTDIR [TEST...]}
shift 2
tests=${*:-"rand_small rand_large rand_conflict random_init reset_mid_traffic backpressure
  retire_with_flush retire_rewrite_match retire_partial_mismatch retire_pair_same_byte
  retire_store_then_load mdp_alias_collision mdp_collision_observed mode_basic mode_aggressive
  reset_predicted_mode check_random atomic_random cluster_private cluster_random_shared cluster_random_backpressure
  misalign_random misalign_in_page misalign_color_random drain_split_store_random drain_contested_random"}
first=${SOAK_FIRST:-1000}
count=${SOAK_COUNT:-200}
seeds=${SOAK_SEEDS:-}
variants=${SOAK_VARIANTS:-"plain randinit"}
jobs=${SOAK_JOBS:-2}
limit=${SOAK_TIMEOUT:-240}

# Refuse to sweep what cannot run
if [ ! -x "$bin" ]; then
  echo "soak: no harness binary at $bin"
  echo "0 passed, 1 failed"
  exit 1
fi
for test in $tests; do
  if ! "$bin" --list | grep -q " $test\( \|\$\)"; then
    echo "soak: $test is not a test of $bin"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$out/logs"
results=$out/results.txt
: > "$results"

# Write one line per run: test, seed, variant. random_init fails by design without a random
# initial state, so it runs in the randinit variant alone.
runs=$out/runs.txt
: > "$runs"
last=$((first + count - 1))
if [ -z "$seeds" ]; then
  seeds=$(seq "$first" "$last")
  span="seeds $first to $last"
else
  span="seeds $(echo $seeds)"
fi
for seed in $seeds; do
  for test in $tests; do
    for variant in $variants; do
      if [ "$test" = random_init ] && [ "$variant" != randinit ]; then
        continue
      fi
      echo "$test $seed $variant" >> "$runs"
    done
  done
done
total=$(wc -l < "$runs")
echo "soak: $total runs of $bin, $jobs at a time, time-out $limit s, $span"
echo "soak: tests $(echo $tests)"
echo "soak: variants $variants"

# Sweep the runs and report progress
started=$(date +%s)
export SOAK_BIN="$bin" SOAK_OUT="$out" SOAK_TIMEOUT="$limit"
xargs -P "$jobs" -L 1 "$0" --one < "$runs" | {
  done_runs=0
  passed=0
  failed=0
  while read -r verdict rest; do
    echo "$verdict $rest" >> "$results"
    done_runs=$((done_runs + 1))
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      echo "$verdict $rest"
    fi
    if [ $((done_runs % 50)) -eq 0 ]; then
      echo "soak: $done_runs of $total runs, $failed failed, $(($(date +%s) - started)) s"
    fi
  done
  if [ "$done_runs" -ne "$total" ]; then
    echo "soak: only $done_runs of $total runs reported, the rest count as failed"
    failed=$((failed + total - done_runs))
  fi
  echo "soak: $(($(date +%s) - started)) s in all, results in $results"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

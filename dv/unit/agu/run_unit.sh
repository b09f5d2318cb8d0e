#!/usr/bin/env bash
# Run every address pipe case and check its verdict line
set -u

binary="$1"
log_dir="$2"
runs=(
  "load_to_use 1"
  "faults 1"
  "split_load 1"
  "priority 1"
  "flush 1"
  "drain_fairness 1"
  "tlb_bare 1"
  "random 1"
  "random 2"
  "random 3"
  "random 4"
)

if [[ ! -x "${binary}" ]]; then
  echo "agu: testbench binary ${binary} is missing"
  exit 1
fi

mkdir -p "${log_dir}"
failures=0
for run in "${runs[@]}"; do
  read -r name seed <<<"${run}"
  log="${log_dir}/${name}_seed${seed}.log"
  echo "agu: running ${name} with seed ${seed}"
  timeout 60 ${COVERAGE_RUN:-} "${binary}" "+case=${name}" "+seed=${seed}" \
    +verilator+rand+reset+2 "+verilator+seed+${seed}" >"${log}" 2>&1
  status=$?
  verdicts=$(grep -c '^TEST agu\.' "${log}")
  if [[ ${status} -ne 0 || ${verdicts} -ne 1 ]]; then
    echo "TEST agu.${name} FAIL exit status ${status}, ${verdicts} verdict lines (see ${log})"
    failures=$((failures + 1))
  elif ! grep -q '^TEST agu\.[a-z_0-9]* PASS$' "${log}"; then
    grep '^TEST agu\.' "${log}"
    failures=$((failures + 1))
  else
    grep '^TEST agu\.' "${log}"
  fi
done

if [[ ${failures} -ne 0 ]]; then
  echo "agu: ${failures} of ${#runs[@]} runs failed"
  exit 1
fi
echo "agu: all ${#runs[@]} runs passed"

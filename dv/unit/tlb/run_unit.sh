#!/usr/bin/env bash
# Run every DTLB case and check its verdict line
set -u

binary="$1"
log_dir="$2"
runs=(
  "perm 1"
  "pmp 1"
  "sfence 1"
  "reset 1"
  "random 1"
  "random 2"
  "random 3"
  "random 4"
)

if [[ ! -x "${binary}" ]]; then
  echo "tlb: testbench binary ${binary} is missing"
  exit 1
fi

mkdir -p "${log_dir}"
failures=0
for run in "${runs[@]}"; do
  read -r name seed <<<"${run}"
  log="${log_dir}/${name}_seed${seed}.log"
  echo "tlb: running ${name} with seed ${seed}"
  timeout 300 ${COVERAGE_RUN:-} "${binary}" "+case=${name}" "+seed=${seed}" \
    +verilator+rand+reset+2 "+verilator+seed+${seed}" >"${log}" 2>&1
  status=$?
  verdicts=$(grep -c '^TEST tlb\.' "${log}")
  if [[ ${status} -ne 0 || ${verdicts} -ne 1 ]]; then
    echo "TEST tlb.${name} FAIL exit status ${status}, ${verdicts} verdict lines (see ${log})"
    failures=$((failures + 1))
  elif ! grep -q '^TEST tlb\.[a-z_0-9]* PASS$' "${log}"; then
    grep '^TEST tlb\.' "${log}"
    failures=$((failures + 1))
  else
    grep '^TEST tlb\.' "${log}"
  fi
done

if [[ ${failures} -ne 0 ]]; then
  echo "tlb: ${failures} of ${#runs[@]} runs failed"
  exit 1
fi
echo "tlb: all ${#runs[@]} runs passed"

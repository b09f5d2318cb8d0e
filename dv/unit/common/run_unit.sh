#!/usr/bin/env bash
# Run unit testbench cases and check their verdict lines
set -u

# Name each result after its seed when one case runs with several seeds
seed_names=0
if [[ "${1:-}" == "--seed-names" ]]; then
  seed_names=1
  shift
fi
if [[ $# -lt 5 ]]; then
  echo "usage: run_unit.sh [--seed-names] UNIT TIMEOUT BINARY LOG_DIR 'CASE SEED'..."
  exit 2
fi
unit="$1"
limit="$2"
binary="$3"
log_dir="$4"
shift 4
runs=("$@")

if [[ ! -x "${binary}" ]]; then
  echo "${unit}: testbench binary ${binary} is missing"
  exit 1
fi

mkdir -p "${log_dir}"
failures=0
selected=0
for run in "${runs[@]}"; do
  read -r name seed <<<"${run}"
  run_name="${unit}.${name}"
  if [[ ${seed_names} -eq 1 ]]; then
    run_name="${run_name}.seed${seed}"
  fi

  # Skip runs that a non-empty UNIT_TESTS does not name. A case that prints its seed in its name (agu and
  # tlb random) is selected by that name or by the name of the case, which selects every seed.
  selection=" ${UNIT_TESTS:-} "
  if [[ -n "${selection// /}" && "${selection}" != *" ${run_name} "* &&
    "${selection}" != *" ${unit}.${name}_seed${seed} "* ]]; then
    continue
  fi
  selected=$((selected + 1))

  log="${log_dir}/${name}_seed${seed}.log"
  echo "${unit}: running ${name} with seed ${seed}"
  timeout "${limit}" ${COVERAGE_RUN:-} "${binary}" "+case=${name}" "+seed=${seed}" \
    +verilator+rand+reset+2 "+verilator+seed+${seed}" >"${log}" 2>&1
  status=$?
  verdicts=$(grep -c "^TEST ${unit}\." "${log}")
  verdict=$(grep "^TEST ${unit}\." "${log}")
  if [[ ${seed_names} -eq 1 ]]; then
    verdict=$(echo "${verdict}" | sed -E "s/^(TEST [^ ]+)/\1.seed${seed}/")
  fi
  if [[ ${status} -ne 0 || ${verdicts} -ne 1 ]]; then
    echo "TEST ${run_name} FAIL exit status ${status}, ${verdicts} verdict lines (see ${log})"
    failures=$((failures + 1))
  elif ! grep -q "^TEST ${unit}\.[a-z_0-9]* PASS\$" "${log}"; then
    echo "${verdict}"
    failures=$((failures + 1))
  else
    echo "${verdict}"
  fi
done

if [[ ${failures} -ne 0 ]]; then
  echo "${unit}: ${failures} of ${selected} runs failed"
  exit 1
fi
echo "${unit}: all ${selected} runs passed"

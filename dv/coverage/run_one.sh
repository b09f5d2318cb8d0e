#!/usr/bin/env bash
# Coverage run wrapper
set -u

data_dir=$1
shift

# Name the data file after the run, less the simulator's own plusargs
name=$(basename "$1")
for arg in "${@:2}"; do
  case "${arg}" in
    +verilator+*) ;;
    *) name="${name}.${arg#+}" ;;
  esac
done
name=$(printf '%s' "${name}" | tr -c 'A-Za-z0-9._=-' '_' | cut -c1-120)

# Add a random part, because a run may be repeated with the same arguments
mkdir -p "${data_dir}"
data_file=$(mktemp -p "${data_dir}" --suffix=.dat "${name}.XXXXXX")

exec "$@" "+verilator+coverage+file+${data_file}"

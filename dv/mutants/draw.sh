#!/usr/bin/env bash
# Draw mutant lines
set -euo pipefail

usage="usage: draw.sh [-n COUNT] [-c CONTROL_COUNT] [-s SEED] [-t TABLE] [-u UNITS] [-o UNIT]... [-f FILE]... [-g REVISION]"

here=$(cd "$(dirname "$0")" && pwd)
count=30
control_count=""
seed="ronda-lsu"
table="$here/mutants.tsv"
units="$here/units.tsv"
only=()
python=${PYTHON:-python3}

while getopts "n:c:s:t:u:o:f:g:" option; do
  case "$option" in
    n) count=$OPTARG ;;
    c) control_count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) table=$OPTARG ;;
    u) units=$OPTARG ;;
    o) only+=(--unit "$OPTARG") ;;
    f) only+=(--file "$OPTARG") ;;
    g) only+=(--changed-since "$OPTARG") ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
done
if [ -z "$control_count" ]; then
  control_count=$((count / 2))
fi
data_count=$((count - control_count))

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Make a byte stream from the seed, so that shuf draws the same lines each time
"$python" -c '
import hashlib, sys
seed = sys.argv[1].encode()
out = sys.stdout.buffer
for block in range(1 << 15):
    out.write(hashlib.sha256(seed + block.to_bytes(4, "little")).digest())
' "$seed" > "$work/random"

# List the lines that can take a fault and are not yet in the table
echo "draw: listing candidate lines from $units"
"$python" "$here/faults.py" candidates --units "$units" --table "$table" "${only[@]}" > "$work/candidates"
awk -F'\t' '$4 == "control"' "$work/candidates" > "$work/control"
awk -F'\t' '$4 == "data"' "$work/candidates" > "$work/data"
echo "draw: $(wc -l < "$work/control") control and $(wc -l < "$work/data") data lines to draw from"
if [ "$(wc -l < "$work/control")" -lt "$control_count" ] || [ "$(wc -l < "$work/data")" -lt "$data_count" ]; then
  echo "draw: too few candidate lines for $control_count control and $data_count data rows" >&2
  exit 1
fi

# Draw once from each class and append the rows
{
  shuf -n "$control_count" --random-source="$work/random" "$work/control"
  shuf -n "$data_count" --random-source="$work/random" "$work/data"
} | "$python" "$here/faults.py" emit --table "$table"
echo "draw: $control_count control and $data_count data rows drawn with seed '$seed' into $table"

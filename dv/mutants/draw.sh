#!/bin/bash
# draw.sh UNIT COUNT SEED TEST FILES... : appends COUNT new rows for UNIT to mutants.tsv
set -eu
unit=$1
count=$2
seed=$3
test_target=$4
shift 4
here=$(dirname "$0")
table=$here/mutants.tsv

seeded() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

candidates=$(mktemp)
trap 'rm -f "$candidates" "$candidates".*' EXIT
python3 "$here/mutate.py" candidates "$@" >"$candidates"

half=$((count / 2))
grep '	control	' "$candidates" | shuf -n "$half" --random-source=<(seeded "$seed-control") >"$candidates.control" || true
grep '	data	' "$candidates" | shuf -n "$((count - half))" --random-source=<(seeded "$seed-data") >"$candidates.data" || true
cat "$candidates.control" "$candidates.data" | python3 "$here/mutate.py" rows "$unit" "$test_target" "$table"

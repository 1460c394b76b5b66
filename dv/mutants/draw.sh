#!/bin/bash
# draw.sh UNIT COUNT SEED TEST FILES... : appends COUNT new rows for UNIT to mutants.tsv,
# half of them on control lines, or all of one kind with KIND=control or KIND=data.
# LINES=FIRST-LAST draws from that line range of the files only.
# A line that a row already holds is not drawn again.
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
python3 "$here/mutate.py" candidates "$@" | python3 "$here/mutate.py" fresh "$table" >"$candidates.all"
if [ -n "${LINES:-}" ]; then
  awk -F '\t' -v first="${LINES%-*}" -v last="${LINES#*-}" '$2 >= first + 0 && $2 <= last + 0' "$candidates.all" >"$candidates"
else
  cp "$candidates.all" "$candidates"
fi

case "${KIND:-}" in
  "") control=$((count / 2)) ;;
  control) control=$count ;;
  data) control=0 ;;
  *)
    echo "KIND must be control, data or unset" >&2
    exit 1
    ;;
esac
grep '	control	' "$candidates" | shuf -n "$control" --random-source=<(seeded "$seed-control") >"$candidates.control" || true
grep '	data	' "$candidates" | shuf -n "$((count - control))" --random-source=<(seeded "$seed-data") >"$candidates.data" || true
cat "$candidates.control" "$candidates.data" | python3 "$here/mutate.py" rows "$unit" "$test_target" "$table"

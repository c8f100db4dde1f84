#!/usr/bin/env bash
# Equivalence proof of one surviving row with its eqy config
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
config=$root/dv/mutants/eqy/$id.eqy
work=${MUTANT_WORK:-$root/build/mutants}/eqy/$id
export TMPDIR=/tmp

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for side in gold gate; do
  git -C "$root" archive HEAD rtl | tar -x -C "$work/$side"
  cp "$root"/dv/mutants/eqy/*.v "$work/$side/"
done
python3 "$root/dv/mutants/apply.py" "$table" "$id" "$work/gate" > /dev/null
cd "$work"
eqy -j 8 -f "$config" -d run > eqy.log 2>&1 || true
if grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "$id proved equivalent"
else
  tail -n 20 eqy.log
  echo "$id not proved"
  exit 1
fi

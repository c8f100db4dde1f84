#!/usr/bin/env bash
# Replays every committed case through al_sim, at full rate and with random
# stalls, and checks each run with scapy and tshark
set -u
bin=$1
cases=$2
runs=$3
seed=${4:-7}
python=${SIM_PYTHON:-/usr/bin/python3}
here=$(cd "$(dirname "$0")" && pwd)

# A missing tool fails every case
missing=""
[ -x "$bin" ] || missing="$missing al_sim"
command -v tshark > /dev/null || missing="$missing tshark"
"$python" -c 'import scapy.layers.ipsec, cryptography' 2> /dev/null || missing="$missing scapy"

# One run: al_sim, then the checks; prints the first problem on failure
replay() {
  local dir=$1 out=$2 stalls=$3
  local args=(--sa "$dir/sa.txt" --out-dir "$out" --seed "$stalls")
  [ -f "$dir/red.pcap" ] && args+=(--red-in "$dir/red.pcap")
  [ -f "$dir/black.pcap" ] && args+=(--black-in "$dir/black.pcap")
  timeout 300 "$bin" "${args[@]}" > "$out.log" 2>&1
  local rc=$?
  if [ $rc -ne 0 ]; then
    echo "exit $rc, $(grep -m1 -E 'al_sim:|%Error' "$out.log")"
    return 1
  fi
  if ! "$python" "$here/check_out.py" --case "$dir" --run "$out" >> "$out.log" 2>&1; then
    grep -m1 '^  ' "$out.log" | sed 's/^ *//'
    return 1
  fi
}

# Cases listed as sim_<case> in the known failures fail without failing the run
known=$here/../tests/known_failures.txt
is_known() {
  sed -e 's/#.*//' "$known" 2> /dev/null |
    awk -v t="sim_$1" '$1 == t && NF > 1 {found=1} END {exit !found}'
}

pass=0
fail=0
bad=0
rm -rf "$runs"
mkdir -p "$runs"
for dir in "$cases"/*/; do
  dir=${dir%/}
  name=$(basename "$dir")
  [ -f "$dir/sa.txt" ] || continue
  if [ -n "$missing" ]; then
    printf '%-12s FAILED  missing:%s\n' "$name" "$missing"
    fail=$((fail + 1))
    bad=$((bad + 1))
    continue
  fi
  start=$(date +%s)
  mkdir -p "$runs/$name"
  if why=$(replay "$dir" "$runs/$name/full" 0) &&
    why=$(replay "$dir" "$runs/$name/stall" "$seed"); then
    printf '%-12s passed  %3ds  %s\n' "$name" $(($(date +%s) - start)) \
      "$(tail -n 1 "$runs/$name/full.log" | sed 's/^ *//')"
    pass=$((pass + 1))
  elif is_known "$name"; then
    printf '%-12s known failure  %s\n' "$name" "$why"
    fail=$((fail + 1))
  else
    printf '%-12s FAILED  %s\n' "$name" "$why"
    fail=$((fail + 1))
    bad=$((bad + 1))
  fi
done
[ $((pass + fail)) -gt 0 ] || { echo "no cases in $cases"; bad=1; }
echo "$pass passed, $fail failed"
[ "$bad" -eq 0 ]

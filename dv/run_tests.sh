#!/usr/bin/env bash
# Runs every unit testbench and every top-level test on one seed, in parallel,
# and ends with one line of totals. Known failures are listed but do not fail.
set -u
seed=${1:-7}
jobs=${2:-$(nproc)}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/results
tb=$root/build/tb/al_tb
known=$root/dv/tests/known_failures.txt
rm -rf "$out"
mkdir -p "$out"
cd "$root"

is_known() {
  sed -e 's/#.*//' "$known" 2>/dev/null | awk -v t="$1" '$1 == t && NF > 1 {found=1} END {exit !found}'
}

# Unit testbenches, the capture flow and the top-level build run side by side
units=$(ls dv/unit)
(make --no-print-directory -f dv/tb/tb.mk tb-build TB_JOBS=4 > "$out/tb-build.log" 2>&1; echo $? > "$out/tb-build.rc") &
tb_pid=$!
(make --no-print-directory -f dv/sim/sim.mk sim-flow SEED="$seed" SIM_JOBS=4 > "$out/flow-sim.log" 2>&1; echo $? > "$out/flow-sim.rc") &
sim_pid=$!
(make --no-print-directory -f dv/kex/kex.mk kex-test SEED="$seed" > "$out/kex-top.log" 2>&1; echo $? > "$out/kex-top.rc") &
kex_pid=$!
(make --no-print-directory -f dv/pcl/pcl.mk pcl-test SEED="$seed" > "$out/pcl-top.log" 2>&1; echo $? > "$out/pcl-top.rc") &
pcl_pid=$!
(make --no-print-directory -f dv/pcl/chain/chain.mk pcl-chain-test SEED="$seed" > "$out/pcl-chain.log" 2>&1; echo $? > "$out/pcl-chain.rc") &
chain_pid=$!
printf '%s\n' $units | xargs -P "$jobs" -I{} sh -c \
  "make --no-print-directory -C dv/unit/{} test SEED=$seed > '$out/unit-{}.log' 2>&1; echo \$? > '$out/unit-{}.rc'"
wait $tb_pid

tests=$(sed -e 's/#.*//' dv/tests/tests.txt | awk 'NF {print $1}')
if [ "$(cat "$out/tb-build.rc")" = 0 ]; then
  printf '%s\n' $tests | xargs -P "$jobs" -I{} sh -c \
    "timeout 900 '$tb' +test={} +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 > '$out/top-{}.log' 2>&1; echo \$? > '$out/top-{}.rc'"
else
  tail -n 30 "$out/tb-build.log"
fi

pass=0
fail=0
bad=0
wait $sim_pid
wait $kex_pid
wait $pcl_pid
wait $chain_pid
for unit in $units sim kex-top pcl-chain pcl-top; do
  log=$out/unit-$unit.log
  [ "$unit" = sim ] && log=$out/flow-sim.log
  [ "$unit" = kex-top ] && log=$out/kex-top.log
  [ "$unit" = pcl-top ] && log=$out/pcl-top.log
  [ "$unit" = pcl-chain ] && log=$out/pcl-chain.log
  totals=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  rc=$(cat "${log%.log}.rc")
  if [ -n "$totals" ] && [ "$rc" = 0 ]; then
    p=${totals%% passed*}
    f=$(echo "$totals" | sed -E 's/.*passed, ([0-9]+) failed.*/\1/')
    pass=$((pass + p))
    fail=$((fail + f))
    printf 'unit %-20s %s\n' "$unit" "$totals"
  else
    fail=$((fail + 1))
    bad=$((bad + 1))
    printf 'unit %-20s FAILED (rc %s) %s\n' "$unit" "$rc" "${totals:-no totals line}"
  fi
done
for t in $tests; do
  log=$out/top-$t.log
  rc=$(cat "$out/top-$t.rc" 2>/dev/null || echo none)
  if [ "$rc" = 0 ] && grep -q "^PASS $t" "$log"; then
    pass=$((pass + 1))
    printf 'top  %-20s passed\n' "$t"
  elif is_known "$t"; then
    fail=$((fail + 1))
    printf 'top  %-20s known failure\n' "$t"
  else
    fail=$((fail + 1))
    bad=$((bad + 1))
    printf 'top  %-20s FAILED (rc %s) %s\n' "$t" "$rc" "$(grep -m1 -E 'ERROR|FATAL|%Error' "$log" 2>/dev/null)"
  fi
done
echo "$pass passed, $fail failed"
[ "$bad" -eq 0 ]

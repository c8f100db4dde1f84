#!/bin/sh
# Runs the SymbiYosys proofs side by side, one result line each
set -u
formal=$(cd "$(dirname "$0")" && pwd)
out=${1:-$formal/../build/formal}
jobs=${2:-4}
proofs="gcm_ksq fifo_ram:direct fifo_ram:staged ras_fifo ras_pages sad_replay:commit sad_replay:window kex_seq:small kex_seq:full pcl_order:issue pcl_order:exact pcl_order:trie pcl_order:rule pcl_order:verdict pcl_order:config"
mkdir -p "$out"
out=$(cd "$out" && pwd)
export TMPDIR=/tmp

run_one() {
  file=${1%%:*}
  task=${1#*:}
  [ "$task" = "$1" ] && task=
  name=$file${task:+_$task}
  cd "$formal" && timeout 1200 sby -f "$file.sby" -d "$out/$name" $task > "$out/$name.log" 2>&1
}

if [ "${3:-}" = one ]; then
  run_one "$4"
  exit 0
fi

printf '%s\n' $proofs | xargs -P "$jobs" -I{} sh "$0" "$out" "$jobs" one {}

failed=0
for proof in $proofs; do
  file=${proof%%:*}
  task=${proof#*:}
  [ "$task" = "$proof" ] && task=
  name=$file${task:+_$task}
  status=$(awk '{print $1}' "$out/$name/status" 2>/dev/null)
  # A task may set its own mode and depth
  mode=$(awk -v t="$task:" '$1 == "mode" {m = $2} $1 == t && $2 == "mode" {m = $3} END {print m}' "$formal/$file.sby")
  depth=$(awk -v t="$task:" '$1 == "depth" {d = $2} $1 == t && $2 == "depth" {d = $3} END {print d}' "$formal/$file.sby")
  secs=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$out/$name.log" | tail -n 1)
  case "$status:$mode" in
    PASS:prove) result="proved by induction (k = $depth)" ;;
    PASS:bmc) result="bounded, no failure to depth $depth" ;;
    FAIL:*) result="FAILED, trace in $out/$name/engine_0" ;;
    *) result="UNDECIDED or error (${status:-no status})" ;;
  esac
  printf 'formal %-18s %-42s %5s s\n' "$name" "$result" "${secs:-?}"
  [ "$status" = PASS ] || failed=$((failed + 1))
done
[ "$failed" = 0 ]

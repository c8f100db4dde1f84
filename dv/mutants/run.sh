#!/usr/bin/env bash
# Runs every row of the mutant table on its own export of HEAD
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$root/dv/mutants/waivers.txt}
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
build_limit=${MUTANT_BUILD_LIMIT:-1200}
run_limit=${MUTANT_RUN_LIMIT:-900}
seed=${SEED:-7}
# Working-tree files laid over each export, to try a new test before it is committed
overlay=${MUTANT_OVERLAY:-}
export overlay root table work build_limit run_limit seed

# One row: export, apply, build, run, and leave a one-line result
run_row() {
  local id=$1 row unit file line class old new test build dir log result moved at rc pid failed
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line class old new test <<< "$row"
  dir=$work/$id
  log=$work/logs/$id.log
  rm -rf "$dir"
  mkdir -p "$dir"
  git -C "$root" archive HEAD rtl dv sw | tar -x -C "$dir"
  mkdir -p "$dir/build"
  for path in $overlay; do
    cp "$root/$path" "$dir/$path"
  done
  moved=""
  if ! at=$(python3 "$root/dv/mutants/apply.py" "$table" "$id" "$dir"); then
    result="line gone"
  else
    [ "$at" = "$line" ] || moved=" (now line $at)"
    # The build target is named after the test target: test to build, kex-test to
    # kex-build, pcl-test to pcl-build
    case $test in
      *kex-test) build="${test%kex-test}kex-build" ;;
      *pcl-test) build="${test%pcl-test}pcl-build" ;;
      *) build="${test% test} build" ;;
    esac
    (cd "$dir" && timeout "$build_limit" $build SEED="$seed") > "$log" 2>&1
    rc=$?
    if [ $rc = 124 ]; then
      result="timed out"
    elif [ $rc != 0 ]; then
      result="no build"
    else
      # The first failing test case settles the row, so we stop there
      : > "$log.run"
      (cd "$dir" && exec timeout "$run_limit" $test SEED="$seed") > "$log.run" 2>&1 &
      pid=$!
      failed=0
      while kill -0 "$pid" 2>/dev/null; do
        if grep -s -q -E '\bFAIL(ED)?\b|%Error' "$log.run"; then
          failed=1
          kill -TERM "$pid"
          break
        fi
        sleep 1
      done
      wait "$pid"
      rc=$?
      cat "$log.run" >> "$log"
      rm -f "$log.run"
      if [ $failed = 1 ]; then
        result=killed
      else
        case $rc in
          0) result=survived ;;
          124) result="timed out" ;;
          *) result=killed ;;
        esac
      fi
    fi
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$result" "$moved" > "$work/logs/$id.result"
  rm -rf "$dir"
}
export -f run_row

if [ "${1:-}" = --row ]; then
  run_row "$2"
  exit 0
fi

mkdir -p "$work/logs"
rm -f "$work"/logs/*.result
start=$(date +%s)

# Longest builds first
ids=$(awk -F '\t' 'NR > 1 {
  rank = index("ras gcm enc sad frg csr dec", $2)
  print rank, $1
}' "$table" | sort -n -k1,1 -s | awk '{print $2}')
[ $# -gt 0 ] && ids="$*"
printf '%s\n' $ids | xargs -P "$jobs" -I{} bash "$0" --row {}

waived() {
  [ -f "$waivers" ] && sed -e 's/#.*//' "$waivers" | awk -v id="$1" '$1 == id && NF > 1 {found = 1} END {exit !found}'
}

killed=0
survived=0
unexplained=0
waived_survivors=0
other=0
for id in $(printf '%s\n' $ids | sort); do
  IFS=$'\t' read -r _ unit result moved < "$work/logs/$id.result"
  test=$(awk -F '\t' -v id="$id" '$1 == id {print $8}' "$table")
  note=""
  case $result in
    killed)
      killed=$((killed + 1))
      ;;
    survived)
      survived=$((survived + 1))
      if waived "$id" && { [ ! -f "$root/dv/mutants/eqy/$id.eqy" ] || "$root/dv/mutants/prove.sh" "$id" > "$work/logs/$id.eqy" 2>&1; }; then
        waived_survivors=$((waived_survivors + 1))
        note=" waived"
        [ -f "$root/dv/mutants/eqy/$id.eqy" ] && note=" waived, proved equivalent by eqy"
      else
        unexplained=$((unexplained + 1))
      fi
      ;;
    *)
      other=$((other + 1))
      if waived "$id"; then note=" explained"; else unexplained=$((unexplained + 1)); fi
      ;;
  esac
  printf '%-4s %-4s %-10s %s%s%s\n' "$id" "$unit" "$result" "$test" "$moved" "$note"
done

echo "$killed killed, $survived survived, $other not run to a verdict, $(($(date +%s) - start)) s"
[ "$unexplained" -eq 0 ] && [ "$waived_survivors" -le 2 ]

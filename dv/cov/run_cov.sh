#!/usr/bin/env bash
# Coverage run of the RTL, called by make coverage with the top-level sources in
# COV_TOP_SOURCES. Any failed step, missing tool or missing file fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/cov
seed=${SEED:-7}
jobs=${COV_JOBS:-$(nproc)}
minimum=${COV_MIN:-90}
limit=${COV_TIMEOUT:-900}
units=${COV_UNITS:-csr dec enc frg gcm ras sad}
flags="--coverage-line --coverage-user --output-split-cfuncs 1000"
cd "$root"

fail() {
  echo "coverage: $*"
  exit 1
}

# Tools and inputs
for tool in verilator verilator_coverage python3 make timeout xargs sed awk; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -n "${COV_TOP_SOURCES:-}" ] || fail "no top-level sources given"
for file in ${COV_TOP_SOURCES} dv/tests/tests.txt dv/cov/exclusions.txt dv/cov/cover_points.txt \
  dv/cov/cov_report.py dv/cov/al_cov_dump.sv dv/cov/al_cov_dump.cpp; do
  [ -f "$file" ] || fail "missing file $file"
done
for unit in $units; do
  [ -f "dv/unit/$unit/Makefile" ] || fail "missing file dv/unit/$unit/Makefile"
done
tests=$(sed -e 's/#.*//' dv/tests/tests.txt | awk 'NF { print $1 }')
[ -n "$tests" ] || fail "no tests in dv/tests/tests.txt"

rm -rf "$out/dat" "$out/logs" "$out/annotated"
mkdir -p "$out/dat" "$out/logs" "$out/top"
start=$(date +%s)

# Coverage set-up is one function of some 20,000 calls unless it is split, and
# gcc then spends many minutes on it, so every build splits functions and the
# top level also compiles its one-time code without optimisation.

# Top-level build, the sources and options of dv/tb/tb.mk plus coverage
echo "bind al_top al_cov_dump u_al_cov_dump ();" > "$out/top/al_cov_bind.sv"
(
  verilator --cc --exe --build -j "$jobs" --top-module al_top --prefix Val_top \
    --Mdir "$out/top/obj" -o "$out/top/al_tb" \
    --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $flags \
    -I"$root/rtl/include" \
    -CFLAGS "-std=c++17 -I$root/dv/model -I$root/dv/tb" \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -LDFLAGS -lcrypto \
    ${COV_TOP_SOURCES} "$root/dv/cov/al_cov_dump.sv" "$out/top/al_cov_bind.sv" \
    "$root/dv/cov/al_cov_dump.cpp" > "$out/logs/build-top.log" 2>&1
  echo $? > "$out/logs/build-top.rc"
) &
top_build=$!

# Unit testbenches from copies of their Makefiles with the coverage options
# added, built and run in build/cov/unit. AL_COV_FILE names the output because
# not every unit testbench passes its arguments to its context.
for unit in $units; do
  dir=$out/unit/$unit
  mkdir -p "$dir"
  top=al_$unit
  [ "$unit" = csr ] && top=al_pwr_csr
  bind="bind $top al_cov_dump u_al_cov_dump ();"
  # Cover points of the plan that the unit testbench can reach at its own
  # ports. The unit Makefiles do not see the bind file, so a changed bind file
  # (the checksum follows the cover file) clears the unit's build.
  cover=dv/cov/al_${unit}_cov.sv
  if [ -f "$cover" ]; then
    bind="$bind
\`include \"$root/$cover\" // $(cksum < "$cover" | awk '{ print $1 }')"
  fi
  if [ "$(cat "$dir/al_cov_bind.sv" 2> /dev/null)" != "$bind" ]; then
    rm -rf "$dir"
    mkdir -p "$dir"
    printf '%s\n' "$bind" > "$dir/al_cov_bind.sv"
  fi
  sed -E 's/^(\t.*)\<verilator /\1verilator $(COV_VFLAGS) /' "dv/unit/$unit/Makefile" > "$dir/Makefile"
  grep -q 'COV_VFLAGS' "$dir/Makefile" || fail "no verilator call found in dv/unit/$unit/Makefile"
done
printf '%s\n' $units | xargs -P 3 -I{} sh -c "\
  AL_COV_FILE='$out/dat/unit-{}.dat' make --no-print-directory -C dv/unit/{} \
  -f '$out/unit/{}/Makefile' test SEED=$seed ROOT='$root' REPO='$root' BUILD='$out/unit/{}' \
  COV_VFLAGS='$flags -Wno-fatal $root/dv/cov/al_cov_dump.sv $out/unit/{}/al_cov_bind.sv $root/dv/cov/al_cov_dump.cpp' \
  > '$out/logs/unit-{}.log' 2>&1; echo \$? > '$out/logs/unit-{}.rc'" &
unit_runs=$!

# Every top-level test on one seed, each with its own coverage file
wait $top_build
if [ "$(cat "$out/logs/build-top.rc")" != 0 ]; then
  grep -E -A4 '%Error|error:' "$out/logs/build-top.log" | head -40
  wait $unit_runs
  fail "top-level build failed, see $out/logs/build-top.log"
fi
echo "top-level build done after $(($(date +%s) - start)) s"
printf '%s\n' $tests | xargs -P "$jobs" -I{} sh -c "\
  timeout $limit '$out/top/al_tb' +test={} +seed=$seed +verilator+seed+$seed \
  +verilator+rand+reset+2 +verilator+coverage+file+'$out/dat/top-{}.dat' \
  > '$out/logs/top-{}.log' 2>&1; echo \$? > '$out/logs/top-{}.rc'"
wait $unit_runs
echo "runs done after $(($(date +%s) - start)) s"

# Results of the runs. A known failure still gives coverage, so it must still
# write its file.
bad=0
is_known() {
  sed -e 's/#.*//' dv/tests/known_failures.txt 2> /dev/null |
    awk -v t="$1" '$1 == t && NF > 1 { found = 1 } END { exit !found }'
}
for unit in $units; do
  if [ "$(cat "$out/logs/unit-$unit.rc")" != 0 ]; then
    echo "unit $unit failed, see $out/logs/unit-$unit.log"
    bad=$((bad + 1))
  elif ! ls "$out/dat/unit-$unit"*.dat > /dev/null 2>&1; then
    echo "unit $unit wrote no coverage file"
    bad=$((bad + 1))
  fi
done
for test in $tests; do
  log=$out/logs/top-$test.log
  if [ ! -f "$out/dat/top-$test.dat" ]; then
    echo "test $test wrote no coverage file, see $log"
    bad=$((bad + 1))
  elif [ "$(cat "$out/logs/top-$test.rc")" = 0 ] && grep -q "^PASS $test" "$log"; then
    :
  elif is_known "$test"; then
    echo "test $test is a known failure, its coverage is kept"
  else
    echo "test $test failed, see $log"
    bad=$((bad + 1))
  fi
done

# Merge, report and annotate
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || fail "merge failed"
python3 dv/cov/cov_report.py --root "$root" --exclusions dv/cov/exclusions.txt \
  --rtl-dat "$out/rtl.dat" --missed "$out/missed.txt" --minimum "$minimum" \
  --cover-plan dv/cov/cover_points.txt --plan-skip-prefix c_kex_ --plan-skip-prefix c_pcl_ \
  "$out/merged.dat" | tee "$out/report.txt"
report=${PIPESTATUS[0]}
[ -s "$out/rtl.dat" ] || fail "no RTL coverage written"
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 "$out/rtl.dat" \
  > "$out/logs/annotate.log" 2>&1 || fail "annotation failed"
echo "annotated sources in $out/annotated, missed places in $out/missed.txt"
echo "coverage run took $(($(date +%s) - start)) s"
[ "$bad" -eq 0 ] || fail "$bad runs failed"
[ "$report" -eq 0 ] || fail "below $minimum%, a cover point of the plan missed, or a list out of date"

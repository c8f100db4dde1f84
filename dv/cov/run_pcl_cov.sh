#!/usr/bin/env bash
# Coverage run of al_pcl, called by make coverage with the testbench sources of
# dv/pcl/pcl.mk in PCL_COV_SOURCES. Any failed step, missing tool or missing
# file fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/cov/pcl
seed=${SEED:-7}
jobs=${COV_JOBS:-$(nproc)}
minimum=${COV_MIN:-90}
limit=${COV_TIMEOUT:-900}
flags="--coverage-line --coverage-user --output-split-cfuncs 1000"
cd "$root"

fail() {
  echo "pcl coverage: $*"
  exit 1
}

# Tools and inputs
for tool in verilator verilator_coverage python3 timeout xargs sed awk; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -n "${PCL_COV_SOURCES:-}" ] || fail "no testbench sources given"
for file in ${PCL_COV_SOURCES} rtl/pcl.f dv/pcl/tests.txt dv/cov/pcl_exclusions.txt \
  dv/cov/cover_points.txt dv/cov/cov_report.py dv/cov/al_pcl_cov.sv dv/cov/al_cov_dump.sv \
  dv/cov/al_cov_dump.cpp; do
  [ -f "$file" ] || fail "missing file $file"
done
tests=$(sed -e 's/#.*//' dv/pcl/tests.txt | awk 'NF { print $1 }')
[ -n "$tests" ] || fail "no tests in dv/pcl/tests.txt"

rm -rf "$out/dat" "$out/logs" "$out/annotated"
mkdir -p "$out/dat" "$out/logs"
start=$(date +%s)

# Build with the sources and options of dv/pcl/pcl.mk plus coverage and the
# cover points of the plan
echo "bind al_pcl al_cov_dump u_al_cov_dump ();" > "$out/al_cov_bind.sv"
verilator --cc --exe --build -j "$jobs" --top-module al_pcl --prefix Vpcl \
  --Mdir "$out/obj" -o "$out/pcl_tb" \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $flags \
  -I"$root/rtl/include" \
  -CFLAGS "-O2 -std=c++17 -I$root/dv/pcl" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
  ${PCL_COV_SOURCES} "$root/dv/cov/al_pcl_cov.sv" "$root/dv/cov/al_cov_dump.sv" \
  "$out/al_cov_bind.sv" "$root/dv/cov/al_cov_dump.cpp" > "$out/logs/build.log" 2>&1 || {
  grep -E -A4 '%Error|error:' "$out/logs/build.log" | head -40
  fail "build failed, see $out/logs/build.log"
}
echo "pcl build done after $(($(date +%s) - start)) s"

# Every test on one seed, each with its own coverage file
printf '%s\n' $tests | xargs -P "$jobs" -I{} sh -c "\
  AL_COV_FILE='$out/dat/pcl-{}.dat' timeout $limit '$out/pcl_tb' +test={} +seed=$seed \
  +verilator+seed+$seed +verilator+rand+reset+2 > '$out/logs/{}.log' 2>&1; \
  echo \$? > '$out/logs/{}.rc'"
echo "pcl runs done after $(($(date +%s) - start)) s"

bad=0
for test in $tests; do
  log=$out/logs/$test.log
  if [ ! -f "$out/dat/pcl-$test.dat" ]; then
    echo "test $test wrote no coverage file, see $log"
    bad=$((bad + 1))
  elif [ "$(cat "$out/logs/$test.rc")" != 0 ] || ! grep -q "^PASS $test" "$log"; then
    echo "test $test failed, see $log"
    bad=$((bad + 1))
  fi
done

# Merge, report and annotate, with the al_pcl points of the plan only
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || fail "merge failed"
python3 dv/cov/cov_report.py --root "$root" --exclusions dv/cov/pcl_exclusions.txt \
  --rtl-dat "$out/rtl.dat" --missed "$out/missed.txt" --minimum "$minimum" \
  --cover-plan dv/cov/cover_points.txt --plan-prefix c_pcl_ --units pcl,common \
  "$out/merged.dat" | tee "$out/report.txt"
report=${PIPESTATUS[0]}
[ -s "$out/rtl.dat" ] || fail "no RTL coverage written"
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 "$out/rtl.dat" \
  > "$out/logs/annotate.log" 2>&1 || fail "annotation failed"
echo "annotated sources in $out/annotated, missed places in $out/missed.txt"
echo "pcl coverage run took $(($(date +%s) - start)) s"
[ "$bad" -eq 0 ] || fail "$bad runs failed"
[ "$report" -eq 0 ] || fail "below $minimum%, a cover point of the plan missed, or a list out of date"

#!/bin/sh
# Summary of make synth: cells, macros and worst slacks; fails on a missing figure
set -eu
dir=$1
cells=$(awk '/cells$/ {n=$1} END {print n}' "$dir/cells.rpt")
macros=$(grep -c 'RM_IHPSG13_' "$dir/netlist.v" || true)
area=$(awk '/Chip area for module/ {print $NF}' "$dir/cells.rpt")
for figure in "$cells" "$area"; do
  [ -n "$figure" ] || { echo "synth report: missing figure"; exit 1; }
done
echo "cells        $cells"
echo "macros       $macros"
echo "area_um2     $area"
cat "$dir/timing.rpt"
awk '$2 < 0 {bad=1} END {exit bad}' "$dir/timing.rpt" || { echo "synth: negative slack"; exit 1; }
grep -q setup_slack_slow_ns "$dir/timing.rpt" && grep -q hold_slack_fast_ns "$dir/timing.rpt"

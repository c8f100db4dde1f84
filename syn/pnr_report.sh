#!/bin/sh
# Summary of make pnr; fails on a missing figure, an open net, a DRC or negative slack
set -eu
dir=$1
summary=$(ls "$dir"/reports/ihp-sg13g2/*/base/pnr_summary.txt 2>/dev/null | head -n 1)
[ -n "$summary" ] || { echo "pnr report: no summary in $dir"; exit 1; }
cat "$dir/wall.txt" "$summary" > "$dir/pnr.rpt"

for key in wall_min cells macros cell_area_um2 macro_area_um2 die_um nets routed_nets drc \
  setup_slow_ns hold_slow_ns recovery_slow_ns removal_slow_ns \
  setup_fast_ns hold_fast_ns recovery_fast_ns removal_fast_ns; do
  grep -q "^$key -\{0,1\}[0-9]" "$dir/pnr.rpt" || { echo "pnr report: missing $key"; exit 1; }
done
cat "$dir/pnr.rpt"

awk '
  $1 == "nets" { nets = $2 }
  $1 == "routed_nets" { routed = $2 }
  $1 == "drc" && $2 > 0 { print "pnr: " $2 " router DRC violations"; bad = 1 }
  $1 ~ /_ns$/ && $2 < 0 { print "pnr: negative " $1; bad = 1 }
  END {
    if (routed != nets) { print "pnr: " nets - routed " nets not routed"; bad = 1 }
    exit bad
  }' "$dir/pnr.rpt"

#!/bin/sh
# Summary of make synth; fails on a missing figure, an unparsed line, negative
# setup slack or a combinational path from an input to an output of one unit
set -eu
dir=$1
for f in wall.txt timing.rpt; do
  [ -s "$dir/$f" ] || { echo "synth report: no $dir/$f"; exit 1; }
done
cat "$dir/wall.txt" "$dir/timing.rpt"

awk '
  NR == 1 {
    if ($1 != "unit" || NF != 7) { print "synth report: no header in timing.rpt"; bad = 1 }
    next
  }
  $1 == "buffers" && NF == 2 && $2 ~ /^[0-9]+$/ { next }
  NF != 7 || $2 !~ /^[0-9]+$/ || $3 !~ /^[0-9]+$/ || $4 !~ /^[0-9]+$/ || $5 !~ /^[0-9]+$/ {
    print "synth report: unparsed line: " $0
    bad = 1
    next
  }
  $6 !~ /^-?[0-9]+\.[0-9]+$/ || $7 !~ /^-?[0-9]+\.[0-9]+$/ {
    print "synth report: no setup slack for " $1
    bad = 1
    next
  }
  $6 < 0 || $7 < 0 { print "synth: negative setup slack in " $1; bad = 1 }
  $1 == "total" { total = 1 }
  END {
    if (!total) { print "synth report: no total line"; bad = 1 }
    exit bad
  }' "$dir/timing.rpt" || status=1

# Combinational paths from input to output ports of one unit
if [ -n "${SYN_TOP:-}" ]; then
  rm -f "$dir/io_paths.rpt"
  SYN_OUT=$dir yosys -q -l "$dir/io_paths.log" -c syn/io_paths.tcl > /dev/null 2>&1 || \
    { echo "synth: combinational input to output paths"; status=1; }
  [ -s "$dir/io_paths.rpt" ] || { echo "synth report: no input to output path report"; exit 1; }
  cat "$dir/io_paths.rpt"
fi

# Placed run (SYN_PLACE=1)
if [ -f "$dir/placed.rpt" ]; then
  [ -s "$dir/placed_timing.rpt" ] || { echo "synth report: no placed_timing.rpt"; exit 1; }
  cat "$dir/placed.rpt" "$dir/placed_timing.rpt"
  awk '$1 ~ /^(setup|recovery)/ && $2 !~ /^-?[0-9]+\.[0-9]+$/ { print "synth report: no figure for " $1; bad = 1 }
    $1 ~ /^(setup|recovery)/ && $2 < 0 { print "synth: negative placed " $1; bad = 1 } END { exit bad }' \
    "$dir/placed_timing.rpt" || status=1
fi
exit ${status:-0}

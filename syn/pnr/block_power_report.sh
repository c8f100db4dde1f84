#!/bin/sh
# Power summary of a block's windows; fails on a missing window or figure, or a poorly annotated VCD
# Usage: block_power_report.sh <block> <out folder> "<windows>" <min annotated %> <stage> <layout>
set -eu
block=$1
out=$2
windows=$3
min_annotated=$4
stage=$5
layout=$6

{
  for w in $windows; do
    for f in "$out/$w.steps" "$out/$w.txt"; do
      [ -f "$f" ] || { echo "$block power report: missing $f" >&2; exit 1; }
    done
    awk -v w="$w" '{ print "step", w, $0 }' "$out/$w.steps"
    awk -v w="$w" '{ print "figure", w, $1, $2 }' "$out/$w.txt"
  done
} > "$out/power.raw"

awk -v block="$block" -v windows="$windows" -v min_annotated="$min_annotated" -v stage="$stage" \
  -v layout="$layout" '
  $1 == "step" && $3 == "window" { from[$2] = $5; to[$2] = $6; next }
  $1 == "step" && $3 == "wall" { walls = walls sprintf("wall %s %s %d s\n", $2, $5, $6); next }
  $1 == "step" && $3 == "check" { checks = checks sprintf("check %s %s %s\n", $2, $4, $5); checked[$2]++; next }
  $1 == "figure" { value[$2, $3] = $4; seen[$2, $3] = 1; next }
  { print block " power report: unparsed line: " $0; bad = 1 }

  function need(w, key) {
    if (!seen[w, key] || value[w, key] !~ /^-?[0-9.e+-]+$/) {
      print block " power report: no " key " for " w
      bad = 1
      return 0
    }
    return value[w, key]
  }
  function mw(x) { return sprintf("%.3f", 1000 * x) }
  function share(part, whole) { return whole > 0 ? sprintf("%.1f%%", 100 * part / whole) : "-" }

  END {
    n = split(windows, win, " ")
    parasitics = value[win[1], "parasitics"]
    if (parasitics == "spef") {
      parasitics = "extracted parasitics"
    } else if (parasitics == "placement") {
      parasitics = "wires estimated on the placement"
    } else if (parasitics == "none") {
      parasitics = "no wire parasitics"
    } else {
      print block " power report: no parasitics line"
      bad = 1
    }
    printf "%s, %s of %s, typical corner (1.20 V, 25 C), %s, mW\n", block, stage, layout, parasitics
    printf "%-7s %-14s %9s %9s %7s %10s %9s %9s %9s %9s %11s\n", "window", "cycles", "total",
      "clock", "share", "clock gate", "sequent.", "combin.", "macro", "VCD pins", "unannotated"
    for (i = 1; i <= n; i++) {
      w = win[i]
      if (!(w in from) || to[w] - from[w] <= 0) {
        print block " power report: no window line for " w
        bad = 1
      }
      if (value[w, "parasitics"] != value[win[1], "parasitics"]) {
        print block " power report: the windows differ in their parasitics"
        bad = 1
      }
      total[w] = need(w, "total_w")
      clock = need(w, "clock_w")
      pins = need(w, "vcd_pins")
      open = need(w, "unannotated_pins")
      printf "%-7s %-14s %9s %9s %7s %10s %9s %9s %9s %9d %11d\n", w, from[w] "-" to[w],
        mw(total[w]), mw(clock), share(clock, total[w]), mw(need(w, "clock_gate_w")),
        mw(need(w, "sequential_w")), mw(need(w, "combinational_w")), mw(need(w, "macro_w")),
        pins, open
      if (pins + open <= 0 || 100 * pins / (pins + open) < min_annotated) {
        printf "%s power report: %s has %d of %d pins annotated from its VCD, below %d%%\n",
          block, w, pins, pins + open, min_annotated
        bad = 1
      }
      if (!checked[w]) {
        print block " power report: no check line for " w
        bad = 1
      }
    }
    for (i = 1; i <= n; i++) {
      if (win[i] == "idle") continue
      if (total["idle"] > 0 && total[win[i]] > 0) {
        printf "ratio idle/%s %.4f\n", win[i], total["idle"] / total[win[i]]
      }
    }
    printf "%s%s", checks, walls
    exit bad
  }' "$out/power.raw" > "$out/power.rpt" || status=$?
cat "$out/power.rpt"
exit ${status:-0}

#!/usr/bin/env bash
# =============================================================================
# grade.sh
# Grades one unit's post-route checks into a summary row
# =============================================================================
# Usage: grade.sh UNIT CHECK_FILE TIME_FILE
# Prints one row of the summary table and exits 1 when the unit fails. A
# missing file or figure fails the unit. A slack from global-route estimates,
# written where extraction failed, is shown with a leading ~ and fails too.

set -u
unit=$1
check=$2
timing=$3
[ -f "$check" ] || check=/dev/null

awk -v unit="$unit" -v timing="$timing" '
  BEGIN {
    split("cells area_um2 setup_WC setup_BC hold_WC hold_BC drc unrouted", names, " ")
    seconds = "-"; peak = "-"
    if ((getline line < timing) > 0) {
      split(line, field, " ")
      seconds = sprintf("%d", field[1]); peak = sprintf("%.1f", field[2] / 1048576)
    }
  }
  { value[$1] = $2 }
  END {
    pass = 1
    for (i = 1; i <= 8; i++) {
      name = names[i]
      if (!(name in value) || value[name] !~ /^-?[0-9]+(\.[0-9]+)?$/) {
        value[name] = ("est_" name in value) ? "~" value["est_" name] : "missing"; pass = 0
      }
    }
    if (pass) {
      if (value["setup_WC"] < 0 || value["setup_BC"] < 0) pass = 0
      if (value["hold_WC"] < 0 || value["hold_BC"] < 0) pass = 0
      if (value["drc"] != 0 || value["unrouted"] != 0) pass = 0
    }
    printf "%-14s %8s %10s %8s %8s %8s %8s %5s %8s %7s %6s %s\n", unit, value["cells"],
      value["area_um2"], value["setup_WC"], value["setup_BC"], value["hold_WC"],
      value["hold_BC"], value["drc"], value["unrouted"], seconds, peak, pass ? "PASS" : "FAIL"
    exit !pass
  }' "$check"

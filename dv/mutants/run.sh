#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# =============================================================================
# usage: run.sh UNIT...
# Runs every row of mutants.tsv whose unit is listed. A mutant is killed when
# its test fails in simulation (an assertion, a check or the cycle watchdog).
# A mutant whose copy does not compile, or whose line has changed, is reported
# and fails the run so the table gets looked at. Exits non-zero on a survivor.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
units=" $* "
status=0
mkdir -p "$work"

while IFS=$'\t' read -r id unit kind operator file line old new test; do
  [ "$id" = id ] && continue
  [[ "$units" == *" $unit "* ]] || continue
  if [[ "$test" == waived* ]]; then
    echo "$id $unit: $test"; continue
  fi
  if [ "$test" = "-" ]; then
    echo "$id $unit: no test named"; status=1; continue
  fi
  copy=$work/$id
  if ! dv/mutants/apply.sh "$id" "$copy"; then
    echo "$id $unit: line $file:$line has changed, the row needs a look"; status=1
    rm -rf "$copy"; continue
  fi
  result=$(cd "$copy" && make --no-print-directory "run-$test" 2>&1 | tail -n 1)
  case "$result" in
    *"FAIL (compile)"*) echo "$id $unit: does not build"; status=1 ;;
    *"wall-clock"*) echo "$id $unit: wall-clock time-out, no kill"; status=1 ;;
    *PASS*) echo "$id $unit: SURVIVED ($test)"; status=1 ;;
    *FAIL*) echo "$id $unit: killed by $test" ;;
    *) echo "$id $unit: no result ($result)"; status=1 ;;
  esac
  rm -rf "$copy"
done < "$table"
exit $status

#!/usr/bin/env bash
# =============================================================================
# run.sh
# Applies each mutant to a copy and runs its test
# =============================================================================
# usage: run.sh UNIT...
# Runs every row of mutants.tsv whose unit is listed, MUTANT_JOBS rows at a
# time. A mutant is killed when its test fails in simulation (an assertion, a
# check or the cycle watchdog).
# A mutant whose copy does not compile, or whose line has changed, is reported
# and fails the run so the table gets looked at. Exits non-zero on a survivor.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
units=" $* "
mkdir -p "$work"

# One row: applies the mutant to a copy, runs its test and writes one verdict
# line to $work/<id>.verdict, which the summary below grades.
run_row() {
  local id=$1 unit=$2 test=$3 where=$4 copy result verdict
  if [[ "$test" == waived* ]]; then
    verdict="$id $unit: $test"
  elif [ "$test" = "-" ]; then
    verdict="$id $unit: no test named"
  else
    copy=$work/$id
    if ! dv/mutants/apply.sh "$id" "$copy"; then
      verdict="$id $unit: line $where has changed, the row needs a look"
    else
      result=$(cd "$copy" && make --no-print-directory "run-$test" 2>&1 | tail -n 1)
      case "$result" in
        *"FAIL (compile)"*) verdict="$id $unit: does not build" ;;
        *"wall-clock"*) verdict="$id $unit: wall-clock time-out, no kill" ;;
        *PASS*) verdict="$id $unit: SURVIVED ($test)" ;;
        *FAIL*) verdict="$id $unit: killed by $test" ;;
        *) verdict="$id $unit: no result ($result)" ;;
      esac
    fi
    rm -rf "$copy"
  fi
  echo "$verdict" > "$work/$id.verdict"
}

ids=()
while IFS=$'\t' read -r id unit kind operator file line old new test; do
  [ "$id" = id ] && continue
  [[ "$units" == *" $unit "* ]] || continue
  ids+=("$id")
  rm -f "$work/$id.verdict"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_row "$id" "$unit" "$test" "$file:$line" &
done < "$table"
wait

status=0
for id in "${ids[@]}"; do
  if [ -s "$work/$id.verdict" ]; then
    cat "$work/$id.verdict"
    grep -q -E ': (killed by|waived)' "$work/$id.verdict" || status=1
  else
    echo "$id: no verdict written"; status=1
  fi
done
echo "${#ids[@]} mutants run"
exit $status

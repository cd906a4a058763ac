#!/usr/bin/env bash
# =============================================================================
# find.sh
# Names the first unit test that fails on a mutant
# =============================================================================
# usage: find.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/mutants.tsv)
copy=${BUILD:-build}/mutants/find-$id
if ! dv/mutants/apply.sh "$id" "$copy"; then
  echo "$id: no such row, or its line has changed"; rm -rf "$copy"; exit 1
fi
(cd "$copy" && make -k -j2 --no-print-directory test ONLY="$unit" > find.log 2>&1)
grep -E '^[a-z0-9_]+\.[0-9]+ +FAIL' "$copy/find.log" | grep -v -e 'FAIL (compile)' -e 'wall-clock' | head -n 3
grep -q 'FAIL (compile)' "$copy/find.log" && echo "$id: does not build"
rm -rf "$copy"

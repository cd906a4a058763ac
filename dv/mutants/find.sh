#!/usr/bin/env bash
# =============================================================================
# find.sh
# Names the first unit test that fails on a mutant
# =============================================================================
# usage: find.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
id=$1
IFS=$'\t' read -r _ unit kind operator file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
copy=${BUILD:-build}/mutants/find-$id
rm -rf "$copy"; mkdir -p "$copy"
cp -r rtl dv tools Makefile "$copy"/
NEW="$new" LINE="$line" awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
  "$copy/$file" > "$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"
(cd "$copy" && make -k -j8 --no-print-directory test ONLY="$unit" > find.log 2>&1)
grep -E '^[a-z0-9_]+\.[0-9]+ +FAIL' "$copy/find.log" | grep -v -e 'FAIL (compile)' -e 'wall-clock' | head -n 3
grep -q 'FAIL (compile)' "$copy/find.log" && echo "$id: does not build"
rm -rf "$copy"

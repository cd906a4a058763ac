#!/usr/bin/env bash
# =============================================================================
# apply.sh
# Copies the tree and plants one mutant row in the copy
# =============================================================================
# usage: apply.sh ID DEST
# Exits 3 when the row's line no longer holds its old text, and 2 when the
# table has no such row.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
id=$1; copy=$2
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || exit 2
IFS=$'\t' read -r _ _ _ _ file line old new _ <<< "$row"
rm -rf "$copy"; mkdir -p "$copy"
cp -r rtl dv tools pnr Makefile "$copy"/
[ "$(sed -n "${line}p" "$copy/$file")" = "$old" ] || exit 3
NEW="$new" LINE="$line" awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
  "$copy/$file" > "$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

#!/usr/bin/env bash
# =============================================================================
# draw.sh
# Draws mutant lines of one unit into the table
# =============================================================================
# usage: draw.sh UNIT COUNT SEED KIND FILE...
# KIND is control, data or any. Appends up to COUNT rows to mutants.tsv. Lines are drawn with shuf from the
# unit's files, and each line takes the first operator of the fixed list, in
# an order drawn for that line, that applies to it. Rows are only ever added.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
unit=$1; count=$2; seed=$3; want=$4; shift 4

# Fixed operator list: name, old text, new text (tab separated)
operators=$(printf '%s\n' \
  $'eq-ne\t == \t != ' \
  $'ne-eq\t != \t == ' \
  $'and-or\t && \t || ' \
  $'or-and\t || \t && ' \
  $'lt-le\t < \t <= ' \
  $'gt-ge\t > \t >= ' \
  $'ge-gt\t >= \t > ' \
  $'plus-minus\t + \t - ' \
  $'minus-plus\t - \t + ' \
  $'one-zero\t1\'b1\t1\'b0' \
  $'zero-one\t1\'b0\t1\'b1' \
  $'not-drop\t(!\t(' \
  $'inv-drop\t~\t')

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for f in "$@"; do
  awk -v f="$f" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|localparam|parameter|typedef|import|module|endmodule|`)/ { next }
    /for \(/ { next }
    { print f "\t" NR }
  ' "$f"
done > "$candidates"

[ -f "$table" ] || printf 'id\tunit\tkind\toperator\tfile\tline\told\tnew\ttest\n' > "$table"
next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d 'M' | sed 's/^0*//' | sort -n | tail -n 1) + 1 ))
drawn=0

while IFS=$'\t' read -r file line; do
  [ "$drawn" -lt "$count" ] || break
  text=$(sed -n "${line}p" "$file")
  chosen=""
  while IFS=$'\t' read -r name old new; do
    if [[ "$text" == *"$old"* ]]; then chosen=$name; break; fi
  done < <(shuf --random-source=<(yes "$seed.$line") <<< "$operators")
  [ -n "$chosen" ] || continue
  mutated=${text/"$old"/"$new"}
  case "$text" in
    *if\ * | *case* | *valid* | *ready* | *_en* | *"?"*) kind=control ;;
    *) kind=data ;;
  esac
  [ "$want" = any ] || [ "$want" = "$kind" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$chosen" \
    "$file" "$line" "$text" "$mutated" "-" >> "$table"
  next_id=$((next_id + 1))
  drawn=$((drawn + 1))
done < <(shuf --random-source=<(yes "$seed") "$candidates")

#!/usr/bin/env bash
# Murter-COT mutant draw
#
# Usage: dv/mutants/draw.sh UNIT COUNT KIND TEST
#
# Draws COUNT lines of one unit's RTL (the files that rtl/mrt.f, or rtl/mrt_dpc.f
# for a unit dpc/NAME, lists under rtl/UNIT/) whose first operator of operators.txt is of KIND (control or
# datapath), and adds a row for each to mutants.tsv, to be caught by TEST.
# shuf draws with a random source fixed by the unit, the kind and the number of
# rows already in the table, so a draw can be repeated exactly. Lines that a row
# already holds are not drawn again.

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
rtl=$root/rtl
table=$here/mutants.tsv
operators=$here/operators.txt

if [ $# -ne 4 ]; then
  echo "usage: $0 UNIT COUNT KIND TEST" >&2
  exit 2
fi
unit=$1
count=$2
kind=$3
test_name=$4

case $kind in
  control|datapath) ;;
  *) echo "draw: kind must be control or datapath, not $kind" >&2; exit 2 ;;
esac
[[ $count =~ ^[1-9][0-9]*$ ]] || { echo "draw: bad count $count" >&2; exit 2; }
[ -f "$table" ] || { echo "draw: $table is missing" >&2; exit 1; }

# List the unit's files, from the droop and power controller's list for its
# units (dpc/...)
case $unit in
  dpc/*) list=mrt_dpc.f ;;
  *) list=mrt.f ;;
esac
mapfile -t files < <(sed -e 's#//.*##' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' \
  "$rtl/$list" | grep "^$unit/" || true)
if [ ${#files[@]} -eq 0 ]; then
  echo "draw: rtl/$list lists no file under rtl/$unit/" >&2
  exit 1
fi
for file in "${files[@]}"; do
  [ -f "$rtl/$file" ] || { echo "draw: rtl/$file is missing" >&2; exit 1; }
done

# List candidate lines as file, line, old text and new text
candidates=$(cd "$rtl" && awk -v want="$kind" -v table="$table" -v operators="$operators" '
  function quoted(text, n,    i, rest) {
    rest = text
    for (i = 1; i <= n; i++) {
      if (!match(rest, /"[^"]*"/)) return "\001"
      value = substr(rest, RSTART + 1, RLENGTH - 2)
      rest = substr(rest, RSTART + RLENGTH)
    }
    return value
  }
  BEGIN {
    while ((getline line < operators) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/) continue
      split(line, words, /[[:space:]]+/)
      ops++
      op_kind[ops] = words[1]
      op_from[ops] = quoted(line, 1)
      op_to[ops] = quoted(line, 2)
      if (op_from[ops] == "\001" || op_to[ops] == "\001" || op_from[ops] == "") {
        print "draw: bad operator line: " line > "/dev/stderr"
        exit 1
      }
    }
    while ((getline line < table) > 0) {
      if (line ~ /^#/ || line ~ /^id\t/) continue
      split(line, field, "\t")
      taken[field[3] ":" field[4]] = 1
    }
  }
  {
    text = $0
    if (text ~ /\t/) next
    code = text
    sub(/\/\/.*/, "", code)
    if (code ~ /^[[:space:]]*$/) next
    if (code ~ /^[[:space:]]*(localparam|parameter|typedef|import|package|module|endmodule|input|output|`)/) next
    if (code ~ /rst_n/) next
    if ((FILENAME ":" FNR) in taken) next
    for (i = 1; i <= ops; i++) {
      place = index(code, op_from[i])
      if (place > 0) break
    }
    if (i > ops || op_kind[i] != want) next
    new = substr(text, 1, place - 1) op_to[i] substr(text, place + length(op_from[i]))
    old = text
    sub(/^[[:space:]]+/, "", old); sub(/[[:space:]]+$/, "", old)
    sub(/^[[:space:]]+/, "", new); sub(/[[:space:]]+$/, "", new)
    print FILENAME "\t" FNR "\t" old "\t" new
  }
' "${files[@]}")

available=$(printf '%s' "$candidates" | grep -c . || true)
if [ "$available" -lt "$count" ]; then
  echo "draw: only $available $kind lines left in $unit, $count asked" >&2
  exit 1
fi

# Draw
rows=$(grep -v '^#' "$table" | grep -vc '^id	' || true)
seed="murter-$unit-$kind-$rows"
drawn=$(printf '%s\n' "$candidates" | shuf -n "$count" --random-source=<(yes "$seed"))

# Append rows
last=$(grep -v '^#' "$table" | awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }')
printf '# draw: unit %s, %s %s lines, test %s, random source "%s"\n' \
  "$unit" "$count" "$kind" "$test_name" "$seed" >> "$table"
while IFS=$'\t' read -r file line old new; do
  last=$((last + 1))
  id=$(printf 'm%03d' "$last")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
    "$id" "$unit" "$file" "$line" "$old" "$new" "$test_name" "$kind" open >> "$table"
  echo "draw: $id $file:$line  $old  ->  $new"
done <<< "$drawn"

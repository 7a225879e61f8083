#!/usr/bin/env bash
# Murter-COT mutant equivalence
#
# Usage: dv/mutants/equiv/prove.sh ID

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
scopes=$here/scopes.tsv
id=${1:?usage: prove.sh ID}
work=$root/build/mutants/$id/equiv
timeout=${EQUIV_TIMEOUT:-900}
depth=4

fail() {
  echo "equiv $id: $1"
  echo "TEST FAILED: equivalence of $id"
  exit 1
}

for tool in yosys eqy sby yosys-abc; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

# Look up the scope of the row
scope=$(awk -F'\t' -v id="$id" '$1 == id' "$scopes")
[ -n "$scope" ] || fail "no line for $id in $scopes"
IFS=$'\t' read -r _ unit keep <<< "$scope"
[ "$keep" = "-" ] && keep=""

# Pick the block of the row: the droop and power controller's units are
# named dpc/...
row_unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
case $row_unit in
  dpc/*) design=mrt_dpc_top list=mrt_dpc.f ;;
  *) design=mrt_top list=mrt.f ;;
esac

# Apply the change to a copy
rm -rf "$work"
mkdir -p "$work"
where=$("$root/dv/mutants/run.sh" --apply "$id" "$work/gate") || fail "the drawn line is gone"
echo "equiv $id: change applied at $where"

# Name the flip-flop that the line assigns
old=$(awk -F'\t' -v id="$id" '$1 == id { print $5 }' "$table")
flop=$(printf '%s\n' "$old" | sed -n 's/^\([A-Za-z_][A-Za-z0-9_]*\)[[:space:]]*<=.*/\1/p')
unmatched=""
if [ -n "$flop" ]; then
  unmatched="$flop *.$flop"
fi

# Find the module of the unit
top=$design
if [ "$unit" != "-" ]; then
  top=$(yosys -p "read_slang --keep-hierarchy -F $root/rtl/$list --top $design; hierarchy -top $design; ls" 2>&1 \
    | awk -v path="\$$design.$unit" '{ n = length(path) } substr($1, length($1) - n + 1) == path { print $1 }')
  [ "$(printf '%s\n' "$top" | grep -c .)" -eq 1 ] || fail "no single instance $unit in $design"
  echo "equiv $id: scope is the unit $unit ($top)"
else
  echo "equiv $id: scope is $design with ${keep} kept, every other instance cut at its ports"
fi
echo "equiv $id: left unmatched: ${flop:-nothing}"

# Read one side, start it in the state after reset and narrow it to the scope
read_side() {
  local rtl=$1 side=$2 selection="* $design %d *\$$design.u_rst_sync %d" instance
  for instance in $keep; do
    selection="$selection *\$$design.$instance %d"
  done
  echo "read_slang --keep-hierarchy -F $rtl/$list --top $design"
  echo "hierarchy -top $design"
  echo "proc"
  echo "memory_map"
  echo "opt_clean"
  echo "sim -clock clk_i -resetn rst_ni -rstlen 2 -n 2 -w"
  if [ "$top" = "$design" ]; then
    echo "select $selection"
    echo "write_rtlil -selected $work/cut_$side.il"
    echo "select -clear"
    echo "setattr -mod -set keep_hierarchy 1 $selection"
    echo "flatten"
    echo "expose -evert $design/c:* $design/t:\$* %d"
    echo "hierarchy -top $design"
  else
    echo "hierarchy -top $top"
    echo "rename $top ${top%%\$*}"
    echo "flatten"
  fi
  echo "opt_clean"
  echo "select -set state t:\$*ff* %x:+[Q] w:* %i"
  echo "rename -hide w:* x:* %d @state %d"
  if [ -n "$flop" ]; then
    echo "select -assert-min 1 w:$flop w:*.$flop %u"
  fi
}

{
  echo "[gold]"
  read_side "$root/rtl" gold
  echo
  echo "[gate]"
  read_side "$work/gate/rtl" gate
  echo
  echo "[match *]"
  for name in $unmatched; do
    echo "gold-nomatch $name"
    echo "gate-nomatch $name"
  done
  echo
  echo "[collect *]"
  echo "group *"
  echo
  echo "[strategy induction]"
  echo "use sby"
  echo "depth $depth"
  echo "timeout $timeout"
  echo "engine smtbmc yices"
} > "$work/$id.eqy"

# Check that every cut instance is the same on both sides
same_cut() {
  [ -f "$work/cut_gold.il" ] && [ -f "$work/cut_gate.il" ] || return 1
  cmp -s <(grep -v 'attribute .src' "$work/cut_gold.il") <(grep -v 'attribute .src' "$work/cut_gate.il")
}

# Prove it
echo "equiv $id: running eqy, k-induction of depth $depth"
status=0
# Keep TMPDIR short, because ABC can hang on a long one
(cd "$work" && TMPDIR=/tmp eqy -f -d "$work/eqy" "$work/$id.eqy" > "$work/eqy.log" 2>&1) || status=$?
compared=$(cat "$work"/eqy/partitions/*.sv 2> /dev/null | grep -c '^ *miter_cmp_prop #(' || true)
inducted=$(cat "$work"/eqy/strategies/*/induction/*/logfile.txt 2> /dev/null | grep -c "successful proof by k-induction" || true)
if [ "$top" = "$design" ] && ! same_cut; then
  fail "an instance cut at its ports differs between the two sides, so it must be kept"
fi
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log" \
  && ! grep -q "Failed to prove" "$work/eqy.log" && [ "$compared" -gt 0 ] && [ "$inducted" -gt 0 ]; then
  echo "equiv $id: $compared matched ports and flip-flops compared at every cycle, proved by k-induction"
  echo "equiv $id: equivalent, unbounded"
  echo "TEST PASSED"
elif grep -q "partitions not equivalent" "$work/eqy.log"; then
  fail "eqy found a difference (see $work/eqy/strategies)"
else
  grep -E "Could not prove|ERROR" "$work/eqy.log" | head -n 5 || true
  fail "eqy did not decide (see $work/eqy.log)"
fi

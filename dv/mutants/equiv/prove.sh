#!/usr/bin/env bash
# Murter-COT mutant equivalence
#
# Usage: dv/mutants/equiv/prove.sh ID [DEPTH]

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
id=${1:?usage: prove.sh ID [DEPTH]}
depth=${2:-8}
work=$root/build/mutants/$id/equiv

fail() {
  echo "equiv $id: $1"
  echo "TEST FAILED: equivalence of $id"
  exit 1
}

command -v yosys > /dev/null || fail "yosys is not on PATH"
command -v sby > /dev/null || fail "sby is not on PATH"

# Apply the change to a copy
rm -rf "$work"
mkdir -p "$work"
where=$("$root/dv/mutants/run.sh" --apply "$id" "$work/gate") || fail "the drawn line is gone"
echo "equiv $id: change applied at $where"

# Name the flip-flop that the line assigns
old=$(awk -F'\t' -v id="$id" '$1 == id { print $5 }' "$table")
flop=$(printf '%s\n' "$old" | sed -n 's/^\([A-Za-z_][A-Za-z0-9_]*\)[[:space:]]*<=.*/\1/p')
keep=""
if [ -n "$flop" ]; then
  echo "equiv $id: $flop is left out of the comparison"
  keep="*/w:*.$flop %d"
fi

# Read one side, flattened
read_side() {
  cat << SIDE
read_slang -F $1/mrt.f --top mrt_top
hierarchy -top mrt_top
proc
flatten
memory -nomap
memory_map
opt_clean
rename mrt_top $2
design -stash $2
SIDE
}

{
  read_side "$root/rtl" gold
  read_side "$work/gate/rtl" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  if [ -n "$flop" ]; then
    echo "select -assert-min 1 gold/w:*.$flop"
    echo "select -assert-min 1 gate/w:*.$flop"
  fi
  echo "expose -dff -shared gold/w:* gate/w:* %u $keep"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  echo "setundef -init -zero"
  echo "write_rtlil $work/miter.il"
} > "$work/miter.ys"

echo "equiv $id: building the miter"
yosys -q -l "$work/miter.log" "$work/miter.ys" > /dev/null 2>&1 || fail "the miter did not build (see $work/miter.log)"

cat > "$work/miter.sby" << SBY
[options]
mode bmc
depth $depth

[engines]
abc bmc3

[script]
read_rtlil miter.il
prep -top miter

[files]
$work/miter.il
SBY

echo "equiv $id: searching $depth cycles"
if sby -f -d "$work/sby" "$work/miter.sby" > "$work/sby.log" 2>&1 && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "equiv $id: no difference within $depth cycles"
  echo "TEST PASSED"
else
  tail -n 5 "$work/sby.log"
  fail "a difference was found or the search did not finish (see $work/sby.log)"
fi

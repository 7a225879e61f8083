#!/usr/bin/env bash
# Murter-COT mutant runner
#
# Usage: dv/mutants/run.sh [UNIT...]
#
# Runs every open row of mutants.tsv (or those of the units named): copies rtl/
# to build/mutants/<id>/rtl, applies the row's change there and runs the row's
# test against the copy, with MRT_RTL_ROOT and MRT_BUILD_ROOT pointing into
# build/mutants/<id>/. Only the build steps that the test's program needs are
# run. A top-level mutant starts from the objects of one build of the unchanged
# RTL (build/mutants/base) and compiles only the model files that its change
# touches. A mutant is killed only if the test fails by its own checks, that is
# its log holds a line that begins with "TEST FAILED" (the cycle watchdog
# reports so too) or an assertion failure. A build error, a crash without such
# a line or a wall-clock time-out kills nothing and is reported apart. A row
# whose status is "equivalent: ..." runs its unbounded eqy proof
# (dv/mutants/equiv/prove.sh) instead. Proofs and tests share one pool of
# MUTANT_JOBS slots. The script ends with a TEST PASSED or TEST FAILED line, so
# a unit's share of the table joins CI as one line of its test list, for
# example:
#
#   mutants_cal timeout=3600 dv/mutants/run.sh cal
#
# --one ID runs the test of one row, --prove ID the proof of one row.

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
work=$root/build/mutants
jobs=${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}
kill_pattern='^TEST FAILED|Assertion failed'

# Copy rtl/ to DIR/rtl and apply the row's change there, following the drawn
# line if edits above have moved it; print the line used, or return 1 if the
# line no longer reads as drawn
apply_change() {
  local id=$1 dir=$2 row file line old new now matches
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "mutants: no row $id in the table" >&2; return 2; }
  IFS=$'\t' read -r _ _ file line old new _ <<< "$row"
  rm -rf "$dir/rtl"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  now=$(sed -n "${line}p" "$dir/rtl/$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$now" != "$old" ]; then
    # Take the match nearest the drawn line, since a text that occurs twice
    # (two reset values alike) moves by the same lines as the code around it
    matches=$(OLD=$old awk -v drawn="$line" '{ t = $0; sub(/^[[:space:]]*/, "", t); sub(/[[:space:]]*$/, "", t) }
      t == ENVIRON["OLD"] { d = NR - drawn; if (d < 0) d = -d; print d, NR }' "$dir/rtl/$file" 2> /dev/null | sort -n -k1,1 || true)
    [ -n "$matches" ] || return 1
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -gt 1 ] &&
      [ "$(printf '%s\n' "$matches" | sed -n 1p | cut -d' ' -f1)" = "$(printf '%s\n' "$matches" | sed -n 2p | cut -d' ' -f1)" ]; then
      return 1
    fi
    line=$(printf '%s\n' "$matches" | sed -n 1p | cut -d' ' -f2)
  fi

  # Keep the indentation
  NEW=$new awk -v n="$line" 'NR == n { match($0, /^[[:space:]]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$dir/rtl/$file" > "$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/rtl/$file"
  diff -u "$root/rtl/$file" "$dir/rtl/$file" > "$dir/change.diff" || true
  echo "$file:$line"
}

# Top-level model builds share one set of bench objects and leave out the
# waveform support that no mutant test uses. Each starts from the objects of
# the unchanged build in $work/base, which lies as deep as a mutant's build so
# that the generated makefiles match, and compiles only what its change touches.
base_env=(HARNESS_DIR="$work/harness" TRACE=0 RELOCATABLE=1)
sim_env=(HARNESS_DIR="$work/harness" TRACE=0 REUSE_FROM="$work/base/build/sim/obj")

# Build the unchanged model once; shares that run side by side wait on the lock
build_base() {
  local base=$work/base
  mkdir -p "$base"
  (
    flock 9
    if ! diff -rq "$root/rtl" "$base/rtl" > /dev/null 2>&1; then
      rm -rf "$base/rtl"
      cp -r "$root/rtl" "$base/rtl"
    fi
    env MRT_RTL_ROOT="$base/rtl" MRT_BUILD_ROOT="$base/build" "${base_env[@]}" \
      make -s -f "$root/dv/sim/sim.mk" > "$base/build.log" 2>&1
  ) 9> "$work/base.lock"
}

# Build the droop and power controller's reference model once
# It reads no RTL, so every mutant of that block takes a copy with its
# timestamps instead of compiling it again.
build_dpc_model() {
  local shared=$work/dpc_model_base
  (
    flock 9
    MRT_BUILD_ROOT="$shared" make -s -f "$root/dv/dpc/model/Makefile" > "$work/dpc_model_base.log" 2>&1
  ) 9> "$work/dpc_model_base.lock"
}

# Run one mutant and write its verdict
run_one() {
  local id=$1 row unit file line test_name dir
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line _ _ test_name _ <<< "$row"
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! apply_change "$id" "$dir" > /dev/null; then
    printf '%s\tline-gone\t%s:%s no longer reads as drawn\n' "$id" "$file" "$line" > "$dir/verdict"
    return
  fi

  # Run the test against the copy
  local lists=("$root/dv/tests/tests.txt" "$root/dv/tests/reduced.txt")
  shopt -s nullglob
  lists+=("$root"/dv/tb/*/tests.txt "$root"/dv/dpc/tests/tests.txt "$root"/dv/dpc/tb/*/tests.txt)
  shopt -u nullglob
  # Build only the droop and power controller's domain count that the test runs
  local domain_env=()
  case $unit in
    dpc/*)
      case $test_name in
        *_d1 | *_one_domain) domain_env=(DOMAIN_BUILDS=1) ;;
        *) domain_env=(DOMAIN_BUILDS=4) ;;
      esac
      domain_env+=("VL_OPT=OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
      if build_dpc_model; then
        mkdir -p "$dir/build"
        cp -a "$work/dpc_model_base/dpc_model" "$dir/build/dpc_model"
      fi ;;
  esac
  env MRT_RTL_ROOT="$dir/rtl" MRT_BUILD_ROOT="$dir/build" "${sim_env[@]}" "${domain_env[@]}" \
    python3 "$root/dv/run_tests.py" --jobs 1 --needed-builds --only "$test_name" \
    --log-dir "$dir/tests" --results "$dir/results.tsv" "${lists[@]}" > "$dir/run.log" 2>&1 || true

  local result=""
  [ -f "$dir/results.tsv" ] && result=$(awk -F'\t' -v t="$test_name" '$1 == t { print $2 }' "$dir/results.tsv")
  case $result in
    PASS)
      printf '%s\tsurvived\t%s passed\n' "$id" "$test_name" > "$dir/verdict" ;;
    FAIL)
      if grep -Eq "$kill_pattern" "$dir/tests/$test_name.log"; then
        printf '%s\tkilled\tby %s\n' "$id" "$test_name" > "$dir/verdict"
      else
        printf '%s\terror\t%s failed without a check failing (see %s)\n' "$id" "$test_name" "$dir/tests/$test_name.log" > "$dir/verdict"
      fi ;;
    TIMEOUT)
      printf '%s\ttimeout\t%s ran past its time-out\n' "$id" "$test_name" > "$dir/verdict" ;;
    BUILD)
      printf '%s\tno-build\tthe build of %s failed (see %s)\n' "$id" "$test_name" "$dir/tests" > "$dir/verdict" ;;
    *)
      printf '%s\terror\tthe runner gave no result (see %s)\n' "$id" "$dir/run.log" > "$dir/verdict" ;;
  esac
}

# Run the proof of an equivalent row and write its verdict
prove_one() {
  local id=$1 dir
  dir=$work/$id
  mkdir -p "$dir"
  if "$here/equiv/prove.sh" "$id" > "$dir/proof.log" 2>&1 && grep -qx "TEST PASSED" "$dir/proof.log"; then
    printf '%s\tproved\tequivalent by eqy, unbounded\n' "$id" > "$dir/verdict"
  else
    printf '%s\tunproved\tthe proof failed or did not finish (see %s)\n' "$id" "$dir/proof.log" > "$dir/verdict"
  fi
}

if [ "${1:-}" = "--prove" ]; then
  prove_one "$2"
  cat "$work/$2/verdict"
  exit 0
fi
if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  cat "$work/$2/verdict"
  exit 0
fi
if [ "${1:-}" = "--apply" ]; then
  apply_change "$2" "$3"
  exit
fi

[ -f "$table" ] || { echo "mutants: $table is missing"; echo "TEST FAILED: no mutant table"; exit 1; }
units=("$@")

# Refuse a table with changes that are not committed
if git -C "$root" rev-parse --is-inside-work-tree > /dev/null 2>&1 \
  && [ -n "$(git -C "$root" status --porcelain -- "$table")" ]; then
  echo "mutants: FAILED, commit dv/mutants/mutants.tsv before running it"
  echo "TEST FAILED: mutant table not committed"
  exit 1
fi

# Pick the rows
rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF' "$table")
if [ ${#units[@]} -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v list="${units[*]}" 'BEGIN { n = split(list, u, " "); for (i = 1; i <= n; i++) want[u[i]] = 1 } ($2 in want)')
fi
if [ -z "$rows" ]; then
  echo "mutants: FAILED, the table holds no mutant${units:+ of ${units[*]}} yet (draw them with dv/mutants/draw.sh)"
  echo "TEST FAILED: no mutants"
  exit 1
fi

# Check the waivers across the whole table
bad=0
waived=$(awk -F'\t' '!/^#/ && $1 != "id" && $9 ~ /^waived/' "$table" | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows are waived, two at most are allowed"
  bad=1
fi
while IFS=$'\t' read -r id _ _ _ _ _ _ _ status; do
  case $status in
    open) ;;
    waived:?*|equivalent:?*) ;;
    *) echo "mutants: $id has status '$status'; use open, 'waived: <reason>' or 'equivalent: <proof>'"; bad=1 ;;
  esac
done <<< "$rows"

# Refuse a test that is a listed known issue, because it fails without the
# mutant and so cannot kill it
known=$(cat "$root"/dv/tests/known_issues.txt "$root"/dv/dpc/tests/known_issues.txt 2> /dev/null \
  | awk -F'\t' '!/^#/ && NF { print $1 }')
while IFS=$'\t' read -r id _ _ _ _ _ test_name _ status; do
  if [ "$status" = open ] && printf '%s\n' "$known" | grep -qx -- "$test_name"; then
    echo "mutants: $id names $test_name, a listed known issue that fails without the mutant"
    bad=1
  fi
done <<< "$rows"

open_ids=$(printf '%s\n' "$rows" | awk -F'\t' '$9 == "open" { print $1 }')
equiv_ids=$(printf '%s\n' "$rows" | awk -F'\t' '$9 ~ /^equivalent/ { print $1 }')
closed=$(printf '%s\n' "$rows" | awk -F'\t' '$9 ~ /^waived/' | wc -l)
total=$(printf '%s\n' "$rows" | wc -l)
echo "mutants: $total rows, $closed waived, running the proofs and tests of the others $jobs at a time"
mkdir -p "$work"

# Build the unchanged top level first when a test of an open row runs it
top_tests=$(awk '/\/sim\/mrt_sim / { printf "%s ", $1 }' "$root/dv/tests/tests.txt")
if printf '%s\n' "$rows" | awk -F'\t' -v names="$top_tests" \
  'BEGIN { n = split(names, t, " "); for (i = 1; i <= n; i++) top[t[i]] = 1 } $9 == "open" && ($7 in top) { found = 1 } END { exit !found }'; then
  echo "mutants: building the unchanged top level for the mutants to start from"
  if ! build_base; then
    echo "mutants: the unchanged top level does not build (see $work/base/build.log); each mutant builds from scratch"
  fi
fi

# Prove the equivalent rows and run the open ones in one pool
{
  for id in $equiv_ids; do
    echo "--prove $id"
  done
  for id in $open_ids; do
    echo "--one $id"
  done
} | xargs -P "$jobs" -L 1 bash "$0" | while IFS=$'\t' read -r id verdict detail; do
  printf 'mutants: %-6s %-9s %s\n' "$id" "$verdict" "$detail"
done

# Summary
: > "$work/results.tsv"
for id in $equiv_ids $open_ids; do
  cat "$work/$id/verdict" >> "$work/results.tsv"
done
summary=$(awk -F'\t' '{ n[$2]++ } END { for (v in n) printf "%s %d, ", v, n[v] }' "$work/results.tsv" | sed 's/, $//')
echo "mutants: ${summary:-nothing run}; $closed waived"
if awk -F'\t' '$2 != "killed" && $2 != "proved" { found = 1 } END { exit !found }' "$work/results.tsv"; then
  bad=1
  echo "mutants: every open mutant must be killed and every equivalent one proved; a survivor needs a new test or a proof of equivalence, and a row that does not build or whose line is gone leaves the table"
fi
if [ $bad -ne 0 ]; then
  echo "TEST FAILED: mutants"
  exit 1
fi
echo "TEST PASSED"

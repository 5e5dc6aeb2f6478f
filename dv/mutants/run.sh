#!/usr/bin/env bash
# Run the mutant table, each row on its own copy of the tree
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
parallel=${MUTANT_PARALLEL:-4}
limit=${MUTANT_LIMIT:-900}

# Run one row and print its result line
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6 verdict=$7
  local dir=$work/$id result=survived test rc start
  start=$(date +%s)
  rm -rf "$dir"

  # Create the feature bench folder, because Verilator makes only the last level of its --Mdir
  mkdir -p "$dir/build/feat"
  (cd "$tree" && tar -cf - .) | tar -xf - -C "$dir"
  if [ "$line" = gone ]; then
    result="line gone, the row must leave the table"
  else
    python3 dv/mutants/mutate.py apply "$dir" "$file" "$line" "$old" "$new"
    case $? in
      0) ;;
      1) result="line gone, the row must leave the table" ;;
      *) result="not run, copy failed" ;;
    esac
  fi

  # Run the tests in order until one fails with a verdict
  for test in ${tests//,/ }; do
    [ "$result" = survived ] || break
    if ! grep -qx "$test pass" "$baseline"; then
      result="not run, $test fails without the mutant"
      break
    fi
    echo "mutants: $id (line $line) running $test"
    (cd "$dir" && timeout "$limit" make --no-print-directory JOBS=2 "run-$test") \
      >"$dir/$test.log" 2>&1
    rc=$?
    if [ ! -f "$dir/$test.log" ]; then
      result="not run, copy removed during $test"
    elif [ $rc = 124 ]; then
      result="time-out after ${limit}s in $test"
    elif [ $rc != 0 ] && grep -qE "%Error: Exiting due to|collect2: error|%Error: .make -C|\.(cpp|h):[0-9]+:[0-9]+: error:|No rule to make target" \
      "$dir/$test.log"; then
      result="build error in $test"
    elif [ $rc != 0 ] && grep -qE "%Fatal|Assertion failed|Verilog \\\$stop|FAIL" "$dir/$test.log"; then
      result="killed by $test"
    elif [ $rc != 0 ]; then
      result="not run, $test failed without a verdict"
    fi
  done
  case $result in
    survived) [ -n "$verdict" ] && result="survived, $verdict" ;;
    killed*) rm -rf "$dir/build" ;;
  esac
  printf "%s\t%s\t%s\t%s\n" "$id" "$line" "$result" "$(($(date +%s) - start))s" >>"$results"
  echo "mutants: $id $result ($(($(date +%s) - start))s)"
}
export -f run_one

# Snapshot the committed tree once, so every row of this run sees the same files
mkdir -p "$work"
tree=$(mktemp -d "$work/tree.XXXX")
results=$tree.tsv
baseline=$tree.baseline
export work limit tree results baseline
echo "mutants: copying the committed tree to $tree"
git archive HEAD | tar -xf - -C "$tree"

# Locate every live row in the snapshot, then keep those named in MUTANT_IDS or MUTANT_UNITS
if ! python3 dv/mutants/mutate.py rows "$table" "$tree" >"$tree.rows"; then
  echo "mutants: FAIL, the table could not be read"
  exit 1
fi
live=$(($(tr -cd '\0' <"$tree.rows" | wc -c) / 7))
echo "mutants: $live live rows in the table"
if [ -z "${MUTANT_IDS:-}${MUTANT_UNITS:-}" ] && [ "$live" != 30 ]; then
  echo "mutants: FAIL, the table must hold 30 live rows (run dv/mutants/draw.sh with a new seed)"
  exit 1
fi
while IFS= read -r -d '' id && IFS= read -r -d '' file && IFS= read -r -d '' line &&
  IFS= read -r -d '' old && IFS= read -r -d '' new && IFS= read -r -d '' tests &&
  IFS= read -r -d '' verdict; do
  unit=$(basename "$(dirname "$file")")
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then continue; fi
  if [ -n "${MUTANT_UNITS:-}" ] && [[ " $MUTANT_UNITS " != *" $unit "* ]]; then continue; fi
  printf "%s\0%s\0%s\0%s\0%s\0%s\0%s\0" "$id" "$file" "$line" "$old" "$new" "$tests" "$verdict"
done <"$tree.rows" >"$tree.selected"

# Run every listed test once without a mutant, because a kill counts only where it passes
run_baseline() {
  local test=$1 dir=$work/baseline/$1 rc
  rm -rf "$dir"
  mkdir -p "$dir/build/feat"
  (cd "$tree" && tar -cf - .) | tar -xf - -C "$dir"
  (cd "$dir" && timeout "$limit" make --no-print-directory JOBS=2 "run-$test") >"$dir.log" 2>&1
  rc=$?
  if [ $rc = 0 ]; then
    echo "$test pass" >>"$baseline"
    rm -rf "$dir"
  else
    echo "$test fail" >>"$baseline"
  fi
  echo "mutants: baseline $test $([ $rc = 0 ] && echo passes || echo "FAILS (rc $rc), log in $dir.log")"
}
export -f run_baseline
mkdir -p "$work/baseline"
: >"$baseline"
xargs -0 -n 7 <"$tree.selected" sh -c 'echo "$6"' sh | tr ',' '\n' | sort -u |
  xargs -P "$parallel" -I{} bash -c 'cd "$0" && run_baseline "$1"' "$root" {}

xargs -0 -n 7 -P "$parallel" bash -c 'cd "$0" && run_one "$@"' "$root" <"$tree.selected"

# Summarize, failing on anything that is neither killed nor an accepted survivor
rm -rf "$tree" "$tree.rows" "$tree.selected" "$baseline"
[ -f "$results" ] || { echo "mutants: FAIL, no row ran"; exit 1; }
sort -o "$results" "$results"
cat "$results" >>"$work/results.tsv"
total=$(wc -l <"$results")
killed=$(grep -c $'\tkilled by' "$results")
accepted=$(grep -cE $'\tsurvived, (equivalent|waived)' "$results")
open=$((total - killed - accepted))
echo "mutants: $total run, $killed killed, $accepted survived as equivalent or waived, $open open"
grep -vE $'\t(killed by|survived, (equivalent|waived))' "$results" | sed 's/^/mutants: open /'
if [ "$open" != 0 ]; then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"

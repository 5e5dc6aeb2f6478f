#!/usr/bin/env bash
# Run the mutant table, each row on its own copy of the tree
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
parallel=${MUTANT_PARALLEL:-4}
limit=${MUTANT_LIMIT:-2400}

# Run one row and print its result line
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6 verdict=$7
  local dir=$work/$id result=survived test rc start
  start=$(date +%s)
  rm -rf "$dir"

  # Create the feature bench folder, because Verilator makes only the last level of its --Mdir
  mkdir -p "$dir/build/feat"
  (cd "$tree" && tar -cf - .) | tar -xf - -C "$dir"
  python3 dv/mutants/mutate.py apply "$dir" "$file" "$line" "$old" "$new"
  case $? in
    0) ;;
    1) result="line gone" ;;
    *) result="not run, copy failed" ;;
  esac
  for test in ${tests//,/ }; do
    [ "$result" = survived ] || break
    echo "mutants: $id running $test"
    (cd "$dir" && timeout "$limit" make --no-print-directory JOBS=2 "run-$test") \
      >"$dir/$test.log" 2>&1
    rc=$?
    if [ ! -f "$dir/$test.log" ]; then
      result="not run, copy removed during $test"
    elif [ $rc = 124 ]; then
      result="time-out in $test"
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
  printf "%s\t%s\t%s\n" "$id" "$result" "$(($(date +%s) - start))s" >>"$results"
  echo "mutants: $id $result ($(($(date +%s) - start))s)"
}
export -f run_one

# Snapshot the committed tree once, so every row of this run sees the same files
mkdir -p "$work"
tree=$(mktemp -d "$work/tree.XXXX")
results=$tree.tsv
export work limit tree results
echo "mutants: copying the committed tree to $tree"
git archive HEAD | tar -xf - -C "$tree"

# Select the rows, all of them or those named in MUTANT_IDS or MUTANT_UNITS
tail -n +2 "$table" | while IFS=$'\t' read -r id pool file line old new tests verdict; do
  unit=$(basename "$(dirname "$file")")
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then continue; fi
  if [ -n "${MUTANT_UNITS:-}" ] && [[ " $MUTANT_UNITS " != *" $unit "* ]]; then continue; fi
  printf "%s\0%s\0%s\0%s\0%s\0%s\0%s\0" "$id" "$file" "$line" "$old" "$new" "$tests" "$verdict"
done | xargs -0 -n 7 -P "$parallel" bash -c 'cd "$0" && run_one "$@"' "$root"

# Summarize, failing on anything that is neither killed nor an accepted survivor
rm -rf "$tree"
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

#!/usr/bin/env bash
# Run the mutant table, each row on its own copy of the tree
set -uo pipefail

# Read the whole script before running it, so that editing it cannot disturb a run
{
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
parallel=${MUTANT_PARALLEL:-4}
limit=${MUTANT_LIMIT:-900}
jobs=${MUTANT_JOBS:-2}
begin=$(date +%s)

# Build the benches exactly as the instrumented test run does (one object per generated file
# at -O1, see UNIT_BUILD_FLAGS), so that baselines, rows and the test run share every
# unchanged object through ccache. Coverage counters do not change a bench's verdict.
coverage=${MUTANT_COVERAGE:-1}
vsim_extra=${MUTANT_VSIM_FLAGS:-}

# A kill needs one failing check, so the benches stop at their first one
run_extra=${MUTANT_VSIM_RUN-+stop_at_first_error}

# A test run beside this one (make ci) names its log folder, the file that marks its end,
# and whether its verdicts hold for the committed tree
wait_dir=${MUTANT_WAIT_DIR:-}
wait_done=${MUTANT_WAIT_DONE:-/nonexistent}
baseline_from=${MUTANT_BASELINE_FROM:-}

# Copy the snapshot into a fresh folder
copy_tree() {
  rm -rf "$1"

  # Create a build folder per bench, because Verilator makes only the last level of its --Mdir
  mkdir -p "$1"
  for bench in "$tree"/dv/unit/*/; do
    mkdir -p "$1/build/$(basename "$bench")"
  done
  (cd "$tree" && tar -cf - .) | tar -xf - -C "$1"
}

# Run one bench in a copy and print pass, killed, build error, time-out or no verdict
run_test() {
  local dir=$1 test=$2 log=$1/$2.log rc
  (cd "$dir" && timeout "$limit" make --no-print-directory JOBS="$jobs" COVERAGE="$coverage" \
    MUTANT_VSIM_FLAGS="$vsim_extra" MUTANT_VSIM_RUN="$run_extra" "run-$test") >"$log" 2>&1
  rc=$?

  # Judge only what the bench printed after its build, which announces itself with "<test>: running"
  if [ $rc = 0 ]; then
    echo pass
  elif [ $rc = 124 ]; then
    echo time-out
  elif ! grep -qE "^$test: running" "$log"; then
    echo "build error"
  elif sed -n "/^$test: running/,\$p" "$log" |
    grep -qE "%Fatal|Assertion failed|Verilog \\\$stop|FAIL"; then
    echo killed
  else
    echo "no verdict"
  fi
}

# Note that a bench's objects are in the cache, once per bench
mark_built() {
  grep -qx "$1" "$built" || echo "$1" >>"$built"
}

# Wait until a bench is built, or until its baseline has ended without a build
wait_built() {
  while ! grep -qx "$1" "$built"; do
    sleep 5
  done
}

# Mark a bench built as soon as its log shows the end of its build
watch_build() {
  local log=$1 test=$2 pid=$3
  while kill -0 "$pid" 2>/dev/null; do
    if [ "$log" -nt "$start_mark" ] && grep -q "^$test: running" "$log" 2>/dev/null; then
      mark_built "$test"
      return
    fi
    sleep 5
  done
}

# Run one bench without a mutant, because a kill counts only where it passes
run_baseline() {
  local test=$1 dir=$work/baseline/$1 outcome="" verdict

  # Wait for the bench in a test run beside this one, whose objects the copies then reuse.
  # The rows need only those objects, so they may start when its build ends.
  if [ -n "$wait_dir" ]; then
    while [ ! -f "$wait_dir/$test.result" ] && [ ! -f "$wait_done" ]; do
      if [ "$wait_dir/$test.log" -nt "$start_mark" ] && grep -q "^$test: running" "$wait_dir/$test.log"; then
        mark_built "$test"
      fi
      sleep 5
    done
  fi

  # Take a passing verdict of that run when it ran the committed tree with these options
  if [ -n "$baseline_from" ] && read -r verdict _ <"$baseline_from/$test.result" 2>/dev/null &&
    [ "$verdict" = pass ]; then
    outcome=pass
    echo "mutants: baseline $test taken from $baseline_from/$test.result"
  else
    copy_tree "$dir"
    run_test "$dir" "$test" >"$dir.outcome" &
    watch_build "$dir/$test.log" "$test" $!
    wait
    outcome=$(cat "$dir.outcome")
    rm -f "$dir.outcome"
  fi
  mark_built "$test"
  printf "%s\t%s\n" "$test" "$outcome" >>"$baseline"
  echo "mutants: baseline $test $outcome"
  [ "$outcome" = pass ] && rm -rf "$dir"
}

# Run one row's tests in order until one does not pass
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local dir=$work/$id outcomes="" outcome="" test start

  # Wait for the build of the bench's baseline, whose objects the row's build can then reuse
  wait_built "${tests%%,*}"

  start=$(date +%s)
  copy_tree "$dir"
  if [ "$line" = gone ]; then
    outcomes="line gone"
  else
    python3 dv/mutants/mutate.py apply "$dir" "$file" "$line" "$old" "$new"
    case $? in
      0) ;;
      1) outcomes="line gone" ;;
      *) outcomes="copy failed" ;;
    esac
  fi
  if [ -z "$outcomes" ]; then
    for test in ${tests//,/ }; do
      wait_built "$test"
      echo "mutants: $id (line $line) running $test"
      outcome=$(run_test "$dir" "$test")
      outcomes="$outcomes$test=$outcome;"
      [ "$outcome" = pass ] || break
    done
  fi
  [ "$outcome" = killed ] && rm -rf "$dir/build"
  printf "%s\t%s\t%s\t%s\n" "$id" "$line" "$outcomes" "$(($(date +%s) - start))" >>"$raw"
  echo "mutants: $id ran ${outcomes:-nothing} ($(($(date +%s) - start))s)"
}

# Run a baseline or a row from one job record
run_job() {
  local kind=$1
  shift
  if [ "$kind" = base ]; then
    run_baseline "$1"
  else
    run_row "$@"
  fi
}
export -f copy_tree run_test mark_built wait_built watch_build run_baseline run_row run_job

# Snapshot the committed tree once, so every row of this run sees the same files
mkdir -p "$work"

# Share compiled objects between the copies, because a row changes only a few generated files.
# A cache set up by the caller (make ci) is kept, so the rows also reuse the test run's objects.
if [ -n "${OBJCACHE:-}" ] && [ -n "${CCACHE_DIR:-}" ]; then
  echo "mutants: compiling through $OBJCACHE in $CCACHE_DIR, base $CCACHE_BASEDIR"
elif command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=$root/$work/ccache CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  echo "mutants: compiling through ccache in $CCACHE_DIR"
else
  echo "mutants: ccache not found, every copy compiles in full"
fi
echo "mutants: building every bench with COVERAGE=$coverage${vsim_extra:+ and $vsim_extra}," \
  "running it with ${run_extra:-no extra options}"
tree=$(mktemp -d "$work/tree.XXXX")
results=$tree.tsv
baseline=$tree.baseline
built=$tree.built
raw=$tree.raw
start_mark=$tree.start
touch "$start_mark"
export work limit jobs coverage vsim_extra run_extra tree baseline built raw start_mark wait_dir wait_done \
  baseline_from
echo "mutants: copying the committed tree to $tree"
git archive HEAD | tar -xf - -C "$tree"

# Locate every live row in the snapshot, then keep those named in MUTANT_IDS or MUTANT_UNITS
if ! python3 dv/mutants/mutate.py rows "$table" "$tree" >"$tree.rows"; then
  echo "mutants: FAIL, the table could not be read"
  exit 1
fi
live=$(($(tr -cd '\0' <"$tree.rows" | wc -c) / 7))
echo "mutants: $live live rows in the table"
# A whole-table run needs every pool at its size, thirty rows in the control and data pools
if [ -z "${MUTANT_IDS:-}${MUTANT_UNITS:-}" ] &&
  ! python3 dv/mutants/mutate.py pools "$table" dv/mutants/pools.tsv; then
  echo "mutants: FAIL, a pool does not hold its live rows (run dv/mutants/draw.sh with a new seed)"
  exit 1
fi
declare -A row_tests row_verdict
selected=()
while IFS= read -r -d '' id && IFS= read -r -d '' file && IFS= read -r -d '' line &&
  IFS= read -r -d '' old && IFS= read -r -d '' new && IFS= read -r -d '' tests &&
  IFS= read -r -d '' verdict; do
  unit=$(basename "$(dirname "$file")")
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then continue; fi
  if [ -n "${MUTANT_UNITS:-}" ] && [[ " $MUTANT_UNITS " != *" $unit "* ]]; then continue; fi
  selected+=("$id" "$file" "$line" "$old" "$new" "$tests")
  row_tests[$id]=$tests
  row_verdict[$id]=$verdict
done <"$tree.rows"
[ ${#selected[@]} != 0 ] || { echo "mutants: FAIL, no row selected"; exit 1; }

# Queue every baseline first, benches with the most rows first, then the rows of the other benches.
# Baselines that may take the test run's verdict are not queued but wait beside the rows.
for ((i = 0; i < ${#selected[@]}; i += 6)); do
  echo "${selected[i + 5]%%,*}"
done | sort | uniq -c | sort -k1,1nr -k2 | awk '{ print $2 }' >"$tree.order"
: >"$tree.queued"
: >"$tree.jobs"
while read -r first; do
  for ((i = 0; i < ${#selected[@]}; i += 6)); do
    [ "${selected[i + 5]%%,*}" = "$first" ] || continue
    for test in ${selected[i + 5]//,/ }; do
      grep -qx "$test" "$tree.queued" && continue
      [ -n "$baseline_from" ] || printf "base\0%s\0\0\0\0\0\0" "$test" >>"$tree.jobs"
      echo "$test" >>"$tree.queued"
    done
  done
done <"$tree.order"
tac "$tree.order" | while read -r first; do
  for ((i = 0; i < ${#selected[@]}; i += 6)); do
    [ "${selected[i + 5]%%,*}" = "$first" ] || continue
    printf "row\0%s\0%s\0%s\0%s\0%s\0%s\0" "${selected[@]:i:6}" >>"$tree.jobs"
  done
done

# Run the baselines and the rows side by side
mkdir -p "$work/baseline"
: >"$baseline"
: >"$built"
: >"$raw"
echo "mutants: $((${#selected[@]} / 6)) rows and $(wc -l <"$tree.queued") baselines, $parallel at a time"

# A baseline that can take the test run's verdict only waits for it, so it waits outside the
# slots, which the rows then have to themselves. It runs its own copy beside them if that
# verdict is not a pass.
waiters=()
if [ -n "$baseline_from" ]; then
  while read -r test; do
    run_baseline "$test" &
    waiters+=($!)
  done <"$tree.queued"
fi
xargs -0 -n 7 -P "$parallel" bash -c 'cd "$0" && run_job "$@"' "$root" <"$tree.jobs"
[ ${#waiters[@]} = 0 ] || wait "${waiters[@]}"

# Judge every row, a kill counting only against a bench that passed its baseline
declare -A base
while IFS=$'\t' read -r test outcome; do base[$test]=$outcome; done <"$baseline"
: >"$results"
while IFS=$'\t' read -r id line outcomes seconds; do
  result=survived
  case $outcomes in
    "line gone") result="line gone, the row must leave the table" ;;
    "copy failed") result="not run, copy failed" ;;
  esac
  IFS=';' read -r -a steps <<<"$outcomes"
  for step in "${steps[@]}"; do
    [ "$result" = survived ] || break
    [[ $step == *=* ]] || continue
    test=${step%%=*}
    outcome=${step#*=}
    if [ "${base[$test]:-missing}" != pass ]; then
      result="not judged, $test ${base[$test]:-missing} without the mutant"
    elif [ "$outcome" = killed ]; then
      result="killed by $test"
    elif [ "$outcome" != pass ]; then
      result="$outcome in $test"
    fi
  done
  if [ "$result" = survived ] && [ -n "${row_verdict[$id]}" ]; then
    result="survived, ${row_verdict[$id]}"
  fi
  printf "%s\t%s\t%s\t%ss\n" "$id" "$line" "$result" "$seconds" >>"$results"
done <"$raw"

# Summarize, failing on anything that is neither killed nor an accepted survivor
sort -o "$results" "$results"
cat "$results" >>"$work/results.tsv"
rm -rf "$tree" "$tree".{rows,order,queued,jobs,baseline,built,raw,start}
total=$(wc -l <"$results")
missing=$((${#selected[@]} / 6 - total))
killed=$(grep -c $'\tkilled by' "$results")
accepted=$(grep -cE $'\tsurvived, (equivalent|waived)' "$results")
open=$((total - killed - accepted + missing))
sed 's/^/mutants: result /' "$results"
echo "mutants: $total run, $killed killed, $accepted survived as equivalent or waived, $open open," \
  "$(($(date +%s) - begin))s in all"
[ "$missing" = 0 ] || echo "mutants: $missing selected rows left no result"
if [ "$open" != 0 ]; then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"
exit
}

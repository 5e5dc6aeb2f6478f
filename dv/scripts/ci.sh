#!/usr/bin/env bash
# Continuous integration run of make ci
set -u
cd "$(dirname "$0")/../.."
root=$PWD
cores=${CI_CORES:-$(nproc)}
build=${BUILD:-build}
mkdir -p "$build/ci"
rm -f "$build"/ci/*.step "$build"/ci/*.times

# Size every step from the cores, held to about 2 GB of free memory per slot, so that a
# small machine runs fewer things at once instead of swapping
slots=$cores
memory_slots=$(awk '/^MemAvailable:/ { printf "%d", $2 / 2000000 }' /proc/meminfo 2>/dev/null)
if [ -n "$memory_slots" ] && [ "$memory_slots" -lt "$slots" ]; then
  slots=$((memory_slots > 2 ? memory_slots : 2))
fi
half=$(((slots + 1) / 2))
quarter=$(((slots + 3) / 4))
top_jobs=$slots
test_parallel=$slots
mutant_parallel=$half
formal_parallel=$quarter

# Give every bench build two compile jobs where there are four cores or more
bench_jobs=$((slots >= 4 ? 2 : 1))

# Niceness of the work that no top-level test waits for. The mutant rows keep the normal
# priority below four slots, where a lowered row could run into its wall-clock limit.
early_nice=5
mutant_nice=$((slots >= 4 ? early_nice : 0))
echo "ci: $cores cores, $slots slots, top-level build with $top_jobs jobs, $test_parallel tests," \
  "$mutant_parallel mutant rows and $formal_parallel proofs at a time, $bench_jobs jobs per bench build"

# Share compiled objects between the benches of the test run and the mutant copies
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=$root/$build/ccache CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_NOHASHDIR=1
  rm -rf "$CCACHE_DIR"
  echo "ci: compiling through ccache in $CCACHE_DIR, starting empty"
else
  echo "ci: ccache not found, every bench and mutant copy compiles in full"
fi

# Start lint, elaboration and the proofs beside the tests. They run at a raised priority
# where the system allows it, because the builds beside them would otherwise eat into
# the wall-clock limits of the proofs. Elsewhere nice warns and runs them as they are.
dv/scripts/ci_step.sh checks nice -n -5 make --no-print-directory -j "$half" \
  FORMAL_PARALLEL="$formal_parallel" lint elab formal &
checks=$!

# Start the mutant table at once. Each bench's baseline waits for that bench in the test
# run, so the copies find the unchanged objects in ccache and their time limits cover
# little compiling, and the rows fill the cores while the top-level build runs. The rows
# run at the lower priority of the early unit benches, because every top-level test
# waits for the build and the table waits for the tests in any case.
log_dir=$build/logs
rm -f "$build/ci/tests.done"
for unit in $(make --no-print-directory -s list-unit-tests); do rm -f "$log_dir/$unit.result"; done

# Let the baselines take the test run's verdict when the tree is exactly the committed one,
# because they would run the same bench on the same files with the same options again
baseline_from=
if [ -z "$(git status --porcelain --untracked-files=all 2>/dev/null)" ] &&
  git rev-parse --verify -q HEAD >/dev/null; then
  baseline_from=$log_dir
fi
dv/scripts/ci_step.sh mutants nice -n "$mutant_nice" env MUTANT_PARALLEL="$mutant_parallel" MUTANT_JOBS="$bench_jobs" \
  MUTANT_WAIT_DIR="$log_dir" MUTANT_WAIT_DONE="$build/ci/tests.done" \
  MUTANT_BASELINE_FROM="$baseline_from" make --no-print-directory mutants &
mutants=$!

# Run the tests with coverage on, the top-level build and the unit benches first. The unit
# benches run at a lower priority, because every top-level test waits for the build.
dv/scripts/ci_step.sh tests env TEST_PARALLEL="$test_parallel" TEST_EARLY_NICE="$early_nice" JOBS="$bench_jobs" \
  TOP_JOBS="$top_jobs" make --no-print-directory test COVERAGE=1
touch "$build/ci/tests.done"

# Judge the coverage data of the tests while the checks and the mutant rows finish
dv/scripts/ci_step.sh coverage make --no-print-directory coverage
wait "$checks"
wait "$mutants"

# Summarize every step and fail on any that failed
failed=0
echo "ci: step      status  wall s  CPU s"
for step in checks tests mutants coverage; do
  if [ -f "$build/ci/$step.step" ]; then
    IFS=$'\t' read -r name status wall cpu <"$build/ci/$step.step"
  else
    status=missing wall=- cpu=-
  fi
  printf "ci: %-9s %-7s %6s %6s\n" "$step" "$status" "$wall" "$cpu"
  [ "$status" = 0 ] || failed=1
done
if [ -n "${OBJCACHE:-}" ]; then
  ccache --show-stats 2>/dev/null | grep -E "^ *(Hits|Misses):" | head -2 | sed 's/^ */ci: ccache /'
fi
if [ "$failed" != 0 ]; then
  echo "ci: FAIL"
  exit 1
fi
echo "ci: PASS"

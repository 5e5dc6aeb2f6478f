#!/usr/bin/env bash
# Continuous integration run of make ci
set -u
cd "$(dirname "$0")/../.."
root=$PWD
cores=${CI_CORES:-$(nproc)}
build=${BUILD:-build}
mkdir -p "$build/ci"
rm -f "$build"/ci/*.step "$build"/ci/*.times

# Size every step from the core count
half=$(((cores + 1) / 2))
quarter=$(((cores + 3) / 4))
top_jobs=$cores

# Hold the top-level build to about 2 GB of free memory per compile job
memory_jobs=$(awk '/^MemAvailable:/ { printf "%d", $2 / 2000000 }' /proc/meminfo 2>/dev/null)
if [ -n "$memory_jobs" ] && [ "$memory_jobs" -lt "$top_jobs" ]; then
  top_jobs=$((memory_jobs > 2 ? memory_jobs : 2))
fi
test_parallel=$cores
mutant_parallel=$half
formal_parallel=$quarter
echo "ci: $cores cores, top-level build with $top_jobs jobs, $test_parallel tests," \
  "$mutant_parallel mutant rows and $formal_parallel proofs at a time"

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

# Start the mutant table once the test run has built every unit bench, so that the mutant
# copies find the unchanged objects in ccache and their time limits cover little compiling
log_dir=$build/logs
units=$(make --no-print-directory -s list-unit-tests)
rm -f "$build/ci/tests.done"
for unit in $units; do rm -f "$log_dir/$unit.result"; done
(
  for unit in $units; do
    while [ ! -f "$log_dir/$unit.result" ] && [ ! -f "$build/ci/tests.done" ]; do
      sleep 5
    done
  done
  echo "ci: unit benches built, starting the mutant table"
  dv/scripts/ci_step.sh mutants env MUTANT_PARALLEL="$mutant_parallel" MUTANT_JOBS=2 \
    make --no-print-directory mutants
) &
mutants=$!

# Run the tests with coverage on, the top-level build and the unit benches first
dv/scripts/ci_step.sh tests env TEST_PARALLEL="$test_parallel" JOBS=2 TOP_JOBS="$top_jobs" \
  make --no-print-directory test COVERAGE=1
touch "$build/ci/tests.done"
wait "$checks"
wait "$mutants"

# Judge the coverage data of the tests
dv/scripts/ci_step.sh coverage make --no-print-directory coverage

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

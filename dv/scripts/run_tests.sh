#!/usr/bin/env bash
# Run test targets in parallel, tally them and honour the known-issues list
set -u
cd "$(dirname "$0")/../.."
known_file=dv/known_failing.txt
log_dir=${TEST_LOG_DIR:-build/logs}
parallel=${TEST_PARALLEL:-4}
mkdir -p "$log_dir"

# Run one test target and record its result, wall time and CPU time
run_one() {
  local test=$1 start result cpu
  start=$(date +%s)
  if (
    TEST_NAME=$test make --no-print-directory "run-$test" >"$log_dir/$test.log" 2>&1
    status=$?
    times >"$log_dir/$test.times"
    exit $status
  ); then
    result=pass
  else
    result=fail
  fi
  cpu=$(awk 'NR == 2 {
    split($1, user, /[ms]/)
    split($2, kernel, /[ms]/)
    printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] + 0.5
  }' "$log_dir/$test.times")
  echo "$result $(( $(date +%s) - start )) ${cpu:-0}" >"$log_dir/$test.result"
  echo "done $test: $result after $(( $(date +%s) - start ))s, ${cpu:-0}s CPU"
}

# A -- argument waits for every earlier target before the later ones start
tests=()
echo "tests: running $parallel targets at a time"
running=0
for test in "$@"; do
  if [ "$test" = "--" ]; then
    wait
    running=0
    continue
  fi
  tests+=("$test")
  rm -f "$log_dir/$test.result"
  run_one "$test" &
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
known=0
cpu_total=0
failed_names=""
for test in "${tests[@]}"; do
  read -r result took cpu < "$log_dir/$test.result" 2>/dev/null || { result=fail; took=0; cpu=0; }
  cpu_total=$((cpu_total + ${cpu:-0}))
  listed=0
  if [ -f "$known_file" ] && grep -q "^$test " "$known_file"; then
    listed=1
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $test (${took}s, ${cpu}s CPU)"
    [ "$listed" = 1 ] && echo "NOTE $test passes but is listed in $known_file"
  elif [ "$listed" = 1 ]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $test (${took}s), listed in $known_file, log in $log_dir/$test.log"
  else
    failed=$((failed + 1))
    failed_names="$failed_names $test"
    echo "FAIL $test (${took}s), log in $log_dir/$test.log"
    tail -n 20 "$log_dir/$test.log"
  fi
done
echo "known failing tests that ran and failed: $known"
echo "tests: ${cpu_total}s CPU in all"
[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]

#!/usr/bin/env bash
# Run test targets in parallel, tally them and honour the known-issues list
set -u
cd "$(dirname "$0")/../.."
known_file=dv/known_failing.txt
log_dir=${TEST_LOG_DIR:-build/logs}
parallel=${TEST_PARALLEL:-4}
early_nice=${TEST_EARLY_NICE:-0}
mkdir -p "$log_dir"

# Run one test target and record its result, wall time and CPU time
run_one() {
  local test=$1 niceness=${2:-0} start result cpu
  start=$(date +%s)
  if (
    TEST_NAME=$test nice -n "$niceness" make --no-print-directory "run-$test" >"$log_dir/$test.log" 2>&1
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
  # Write the result in one step, because the scheduler and the mutant runner poll for it
  echo "$result $(( $(date +%s) - start )) ${cpu:-0}" >"$log_dir/$test.result.tmp"
  mv -f "$log_dir/$test.result.tmp" "$log_dir/$test.result"
  echo "done $test: $result after $(( $(date +%s) - start ))s, ${cpu:-0}s CPU"
}

# Targets after a -- argument need the first target (the build they share). The earlier
# targets fill the free slots while it runs, and once it has finished the later targets
# start ahead of any earlier one still queued. When it fails, the later targets are
# recorded as failed without running, because each of them would try the build again.
# TEST_EARLY_NICE lowers the priority of the earlier targets other than the first, so
# that they take the cores the build leaves free rather than slowing it down.
early=()
late=()
after_gate=0
for test in "$@"; do
  if [ "$test" = "--" ]; then
    after_gate=1
  elif [ "$after_gate" = 0 ]; then
    early+=("$test")
  else
    late+=("$test")
  fi
done
gate=${early[0]:-}
tests=("${early[@]}" "${late[@]}")
for test in "${tests[@]}"; do rm -f "$log_dir/$test.result"; done

# Record a later target as failed because the build it needs failed
skip_one() {
  echo "not run: $gate failed, see $log_dir/$gate.log" >"$log_dir/$1.log"
  echo "fail 0 0" >"$log_dir/$1.result.tmp"
  mv -f "$log_dir/$1.result.tmp" "$log_dir/$1.result"
  echo "done $1: not run, $gate failed"
}

echo "tests: running $parallel targets at a time"
running=0
next_early=0
next_late=0
while :; do
  # Pick the next target, the later ones first once the gate has finished
  if [ $next_late -lt ${#late[@]} ] && [ -f "$log_dir/$gate.result" ]; then
    test=${late[next_late]}
    next_late=$((next_late + 1))
    if ! read -r gate_result _ <"$log_dir/$gate.result" || [ "$gate_result" != pass ]; then
      skip_one "$test"
      continue
    fi
  elif [ $next_early -lt ${#early[@]} ]; then
    test=${early[next_early]}
    next_early=$((next_early + 1))
    if [ ${#late[@]} != 0 ] && [ "$test" != "$gate" ]; then
      run_one "$test" "$early_nice" &
      running=$((running + 1))
      if [ "$running" -ge "$parallel" ]; then
        wait -n
        running=$((running - 1))
      fi
      continue
    fi
  elif [ $next_late -lt ${#late[@]} ] && [ "$running" -gt 0 ]; then
    wait -n
    running=$((running - 1))
    continue
  elif [ $next_late -lt ${#late[@]} ]; then
    echo "tests: $gate left no result"
    echo "fail 0 0" >"$log_dir/$gate.result"
    continue
  else
    break
  fi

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

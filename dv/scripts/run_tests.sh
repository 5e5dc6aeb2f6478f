#!/usr/bin/env bash
# Run test targets, tally them and honour the known-issues list
set -u
cd "$(dirname "$0")/../.."
known_file=dv/known_failing.txt
log_dir=build/logs
mkdir -p "$log_dir"
passed=0
failed=0
known=0
failed_names=""
for test in "$@"; do
  echo "=== $test"
  start=$(date +%s)
  if make --no-print-directory "run-$test" >"$log_dir/$test.log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  took=$(( $(date +%s) - start ))
  listed=0
  if [ -f "$known_file" ] && grep -q "^$test " "$known_file"; then
    listed=1
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $test (${took}s)"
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
[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]

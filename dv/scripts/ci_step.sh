#!/usr/bin/env bash
# Timed CI step
# Usage: ci_step.sh NAME COMMAND [ARGS...]
set -u
cd "$(dirname "$0")/../.."
name=$1
shift
times_dir=${CI_TIMES_DIR:-build/ci}
mkdir -p "$times_dir"
start=$(date +%s)
echo "ci: $name started"

# Run the step in a subshell, whose times line counts every process it waited for
(
  "$@"
  status=$?
  times >"$times_dir/$name.times"
  exit $status
)
status=$?

# Report wall and CPU time, user plus system of all children
wall=$(($(date +%s) - start))
cpu=$(awk 'NR == 2 {
  split($1, user, /[ms]/)
  split($2, kernel, /[ms]/)
  printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] + 0.5
}' "$times_dir/$name.times" 2>/dev/null)
if [ -z "$cpu" ]; then
  echo "ci: $name left no CPU time"
  cpu=unknown
fi
printf "%s\t%s\t%s\t%s\n" "$name" "$status" "$wall" "$cpu" >"$times_dir/$name.step"
echo "ci: $name $([ $status = 0 ] && echo passed || echo "FAILED with status $status")," \
  "${wall} s wall, ${cpu} s CPU"
exit $status

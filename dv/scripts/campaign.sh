#!/usr/bin/env bash
# Upset and glitch campaign split over seeds, a few runs at a time
set -u
cd "$(dirname "$0")/../.."
seeds=$1
crossings=$2
parallel=$3
shift 3
log_dir=build/campaign
mkdir -p "$log_dir"
echo "campaign: $seeds seeds of $crossings crossings, $parallel runs at a time"

# Run one seed and record its exit status
run_seed() {
  local seed=$1 start
  start=$(date +%s)
  "${@:2}" +test=campaign +aa_glitch +seed="$seed" +crossings="$crossings" >"$log_dir/seed_$seed.log" 2>&1
  echo $? >"$log_dir/seed_$seed.status"
  echo "campaign: seed $seed done after $(( $(date +%s) - start ))s, status $(cat "$log_dir/seed_$seed.status")" |
    tee "$log_dir/seed_$seed.time"
}

running=0
for seed in $(seq 1 "$seeds"); do
  rm -f "$log_dir/seed_$seed.status" "$log_dir/seed_$seed.log" "$log_dir/seed_$seed.time"
  run_seed "$seed" "$@" &
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Sum the runs; a run without its summary line counts its last progress line and fails
total=0
mismatches=0
failures=0
events=0
seconds=0
for seed in $(seq 1 "$seeds"); do
  log="$log_dir/seed_$seed.log"
  status=$(cat "$log_dir/seed_$seed.status" 2>/dev/null || echo 1)
  summary=$(grep -E '^campaign summary:' "$log" 2>/dev/null | tail -n 1)
  if [ -n "$summary" ]; then
    ran=$(echo "$summary" | sed -E 's/.* ([0-9]+) crossings.*/\1/')
    bad=$(echo "$summary" | sed -E 's/.* ([0-9]+) mismatches.*/\1/')
  else
    progress=$(grep -E 'campaign [0-9]+ of [0-9]+ crossings' "$log" 2>/dev/null | tail -n 1)
    ran=$(echo "$progress" | sed -nE 's/.*campaign ([0-9]+) of .*/\1/p')
    bad=$(echo "$progress" | sed -nE 's/.* ([0-9]+) mismatches.*/\1/p')
    ran=${ran:-0}
    bad=${bad:-0}
    echo "campaign: seed $seed ended without its summary, $ran crossings counted from its progress"
  fi
  if [ "$status" != 0 ] || ! grep -q "^PASS campaign" "$log"; then
    failures=$((failures + 1))
    echo "campaign: seed $seed FAILED, log in $log"
    grep -E 'ERROR|MISMATCH|Assertion|%Error' "$log" | head -n 5
  fi
  counters=$(grep -E 'CNT_UPSET_WTS [0-9]+, CNT_UPSET_REG [0-9]+, CNT_UPSET_CTL [0-9]+' "$log" 2>/dev/null | tail -n 1)
  if [ -n "$counters" ]; then
    counted=$(echo "$counters" | sed -E 's/.*CNT_UPSET_WTS ([0-9]+), CNT_UPSET_REG ([0-9]+), CNT_UPSET_CTL ([0-9]+).*/\1 + \2 + \3/')
    events=$((events + counted))
  fi
  elapsed=$(sed -nE 's/campaign: seed [0-9]+ done after ([0-9]+)s.*/\1/p' "$log_dir/seed_$seed.time" 2>/dev/null)
  seconds=$((seconds + ${elapsed:-0}))
  total=$((total + ran))
  mismatches=$((mismatches + bad))
done
echo "campaign: $total crossings run over $seeds seeds, $mismatches mismatching crossings, $failures failing runs"
echo "campaign: $events correction events counted by CNT_UPSET_WTS, CNT_UPSET_REG and CNT_UPSET_CTL"
if [ "$seconds" -gt 0 ]; then
  echo "campaign: $((total / seconds)) crossings per second per process"
fi
[ "$failures" = 0 ]

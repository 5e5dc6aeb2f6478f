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

# Pull one number out of a line, empty when the field is missing
field() {
  echo "$1" | sed -nE "s/.* ([0-9]+) $2.*/\1/p"
}

# Tally each seed from its summary line, or from its last progress line when
# it stopped early, which then fails the campaign
total=0
mismatches=0
valid_faults=0
assertions=0
failures=0
events=0
seconds=0
printf 'campaign: %4s %9s %10s %8s %7s %10s  %s\n' seed crossings mismatches m_valid errors assertions result
for seed in $(seq 1 "$seeds"); do
  log="$log_dir/seed_$seed.log"
  status=$(cat "$log_dir/seed_$seed.status" 2>/dev/null || echo 1)
  summary=$(grep -E '^campaign summary:' "$log" 2>/dev/null | tail -n 1)
  result=pass
  if [ -n "$summary" ]; then
    line=$summary
  else
    line=$(grep -E 'campaign [0-9]+ of [0-9]+ crossings' "$log" 2>/dev/null | tail -n 1)
    line=$(echo "$line" | sed -E 's/campaign ([0-9]+) of [0-9]+ crossings/\1 crossings/')
    result="stopped early"
  fi
  ran=$(field "$line" crossings)
  bad=$(field "$line" mismatches)
  valid=$(field "$line" 'm_valid faults')
  errs=$(field "$line" errors)
  failed=$(field "$line" 'failed assertions')
  if [ "$status" != 0 ] || ! grep -q "^PASS campaign" "$log"; then
    failures=$((failures + 1))
    reason=""
    if [ "$result" != pass ]; then
      reason=$(grep -m 1 -oE 'cycle watchdog expired|Verilog \$stop|Aborting|%Fatal.*|Segmentation fault|Killed' "$log" 2>/dev/null)
    fi
    [ "$result" = pass ] && result=FAIL
    result="$result, status $status${reason:+, $reason}"
  fi
  printf 'campaign: %4d %9s %10s %8s %7s %10s  %s\n' "$seed" "${ran:--}" "${bad:--}" "${valid:--}" "${errs:--}" \
    "${failed:--}" "$result"
  counters=$(grep -E 'CNT_UPSET_WTS [0-9]+, CNT_UPSET_REG [0-9]+, CNT_UPSET_CTL [0-9]+' "$log" 2>/dev/null | tail -n 1)
  if [ -n "$counters" ]; then
    counted=$(echo "$counters" | sed -E 's/.*CNT_UPSET_WTS ([0-9]+), CNT_UPSET_REG ([0-9]+), CNT_UPSET_CTL ([0-9]+).*/\1 + \2 + \3/')
    events=$((events + counted))
  fi
  elapsed=$(sed -nE 's/campaign: seed [0-9]+ done after ([0-9]+)s.*/\1/p' "$log_dir/seed_$seed.time" 2>/dev/null)
  seconds=$((seconds + ${elapsed:-0}))
  total=$((total + ${ran:-0}))
  mismatches=$((mismatches + ${bad:-0}))
  valid_faults=$((valid_faults + ${valid:-0}))
  assertions=$((assertions + ${failed:-0}))
done
for seed in $(seq 1 "$seeds"); do
  log="$log_dir/seed_$seed.log"
  if ! grep -q "^PASS campaign" "$log" 2>/dev/null; then
    echo "campaign: seed $seed log $log, first errors:"
    grep -E 'ERROR|MISMATCH|Assertion|%Error|%Fatal' "$log" 2>/dev/null | head -n 5
  fi
done
echo "campaign: $total crossings run over $seeds seeds, $mismatches mismatching crossings, $valid_faults m_valid faults," \
  "$assertions failed assertions, $failures failing runs"
echo "campaign: $events correction events counted by CNT_UPSET_WTS, CNT_UPSET_REG and CNT_UPSET_CTL"
grep -hE 'traffic: .* register writes' "$log_dir"/seed_*.log 2>/dev/null | sed 's/^\[[0-9]*\] /campaign: /'
if [ "$seconds" -gt 0 ]; then
  echo "campaign: $((total / seconds)) crossings per second per process"
fi
[ "$failures" = 0 ]

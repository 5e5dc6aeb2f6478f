#!/usr/bin/env bash
# Run every SymbiYosys job and fail on anything but a pass
set -uo pipefail
cd "$(dirname "$0")/../.."
work=${FORMAL_WORK:-build/formal}
parallel=${FORMAL_PARALLEL:-2}
limit=${FORMAL_LIMIT:-1200}

# Jobs as file and task, one per line
jobs="aa_tmr_reg.sby word
aa_tmr_reg.sby bits
aa_clus.sby owner
aa_clus.sby balance
aa_clus.sby ring1
aa_clus.sby ring2
aa_out.sby -
aa_wts_swap.sby -
aa_ctl_phase.sby -"

# Run one job and print its result line with the engine and the depth or proof mode
run_job() {
  local file=$1 task=$2 name dir start status engine mode depth
  name=${file%.sby}$([ "$task" = - ] || echo "_$task")
  dir=$PWD/$work/$name
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "dv/formal/$file")
  mode=$(awk '$1 == "mode" {print $2; exit}' "dv/formal/$file")
  depth=$(awk '$1 == "depth" {print $2; exit}' "dv/formal/$file")
  if [ "$mode" = bmc ]; then
    mode="bounded, depth $depth"
  else
    mode="unbounded"
  fi
  start=$(date +%s)
  echo "formal: $name started"
  (cd dv/formal && timeout "$limit" sby -f -d "$dir" "$file" $([ "$task" = - ] || echo "$task")) \
    >"$dir.log" 2>&1
  status=$(cat "$dir/status" 2>/dev/null || echo "no status")
  status=${status%% *}
  printf "%s\t%s\t%s\t%s\t%ss\n" "$name" "$status" "$engine" "$mode" \
    "$(($(date +%s) - start))" >>"$results"
  echo "formal: $name $status ($(($(date +%s) - start))s)"
}
export -f run_job

if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
  echo "formal: FAIL, sby or yosys is not on PATH"
  exit 1
fi
mkdir -p "$work"
results=$work/results.tsv
: >"$results"
export work limit results
echo "$jobs" | xargs -P "$parallel" -L 1 bash -c 'run_job "$@"' bash

# Summarize, failing on anything that did not pass
sort -o "$results" "$results"
total=$(echo "$jobs" | wc -l)
passed=$(grep -c $'\tPASS\t' "$results")
cat "$results" | sed 's/^/formal: /'
echo "formal: $passed of $total jobs passed"
if [ "$passed" != "$total" ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"

#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
per_pool=15
seed=${1:-aachen-mlp}

# Map each unit to the tests expected to catch its faults, fastest first
declare -A unit_test=(
  [ctl]=ctl [out]=ctl [wts]=wts,top_swaps,top_bank_i2c [rx]=top_random,top_link_errors
  [cal]=mut_cal,top_random,top_max_exponent [seed]=seed [clus]=clus
  [feat]=feat [l1]=mac [l23]=mac [exp]=exp,exp_no_exp
)

# Start the table on the first draw
if [ ! -f "$table" ]; then
  printf "id\tpool\tfile\tline\told\tnew\ttest\tverdict\tanchor\n" >"$table"
fi
next=$(($(wc -l <"$table")))

for pool in control data; do
  if [ "$pool" = control ]; then
    files=$(ls rtl/ctl/*.v rtl/wts/*.v rtl/out/*.v rtl/rx/*.v)
  else
    files=$(ls rtl/cal/*.v rtl/seed/*.v rtl/clus/*.v rtl/feat/*.v rtl/l1/*.v rtl/l23/*.v rtl/exp/*.v)
  fi

  # Count the live rows of the pool, which a draw tops up to fifteen
  live=$(awk -F'\t' -v pool="$pool" 'NR > 1 && $2 == pool && $8 !~ /^left/' "$table" | wc -l)
  need=$((per_pool - live))
  echo "draw: $pool pool has $live live rows, drawing $need with seed $seed"
  [ "$need" -gt 0 ] || continue

  # Draw a fixed-seed sample of candidate lines not already in the table
  # shellcheck disable=SC2086
  while IFS= read -r hit; do
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    text=${rest#*:}
    new=$(python3 dv/mutants/mutate.py pick "$text")
    anchor=$(python3 dv/mutants/mutate.py anchor "$file" "$line")
    unit=$(basename "$(dirname "$file")")
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t%s\n" "$next" "$pool" "$file" "$line" "$text" "$new" \
      "${unit_test[$unit]}" "$anchor" >>"$table"
    echo "draw: m$(printf %02d "$next") $file:$line"
    next=$((next + 1))
  done < <(python3 dv/mutants/mutate.py candidates $files |
    python3 dv/mutants/mutate.py unused "$table" |
    shuf -n "$need" --random-source=<(yes "$seed"))
done
echo "draw: $((next - 1)) rows in $table"

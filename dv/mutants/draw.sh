#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count_per_pool=${1:-15}
seed=${2:-aachen-mlp}

# Map each unit to the test expected to catch its faults
declare -A unit_test=(
  [ctl]=ctl [out]=ctl [wts]=top_swaps,top_bank_i2c [rx]=top_random,top_link_errors
  [cal]=top_random,top_max_exponent [seed]=seed [clus]=clus
  [feat]=feat [l1]=mac [l23]=mac [exp]=exp,exp_no_exp
)

# Draw a fixed-seed sample of candidate lines from one pool
draw() {
  # shellcheck disable=SC2086
  python3 dv/mutants/mutate.py candidates $1 |
    shuf -n "$count_per_pool" --random-source=<(yes "$seed")
}

# Start the table on the first draw
if [ ! -f "$table" ]; then
  printf "id\tpool\tfile\tline\told\tnew\ttest\tverdict\n" >"$table"
fi
next=$(wc -l <"$table")

for pool in control data; do
  if [ "$pool" = control ]; then
    files=$(ls rtl/ctl/*.v rtl/wts/*.v rtl/out/*.v rtl/rx/*.v)
  else
    files=$(ls rtl/cal/*.v rtl/seed/*.v rtl/clus/*.v rtl/feat/*.v rtl/l1/*.v rtl/l23/*.v rtl/exp/*.v)
  fi
  echo "draw: $count_per_pool lines from the $pool pool"
  while IFS= read -r hit; do
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    text=${rest#*:}
    new=$(python3 dv/mutants/mutate.py pick "$text")
    unit=$(basename "$(dirname "$file")")
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\n" "$next" "$pool" "$file" "$line" "$text" "$new" \
      "${unit_test[$unit]}" >>"$table"
    echo "draw: m$(printf %02d "$next") $file:$line"
    next=$((next + 1))
  done < <(draw "$files")
done
echo "draw: $((next - 1)) rows in $table"

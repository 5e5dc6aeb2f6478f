#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
#
#   draw.sh [SEED]                          top up the control and data pools
#   draw.sh SEED POOL TARGET...             top up one pool from the lines of its targets
#
# A target is FILE, FILE:FIRST-LAST[,FIRST-LAST...] or either of them followed by =TESTS,
# which names the tests of the rows drawn from it (for example rtl/wts/aa_wts.v:145-163=wts).
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
pools=dv/mutants/pools.tsv
seed=${1:-aachen-mlp}
[ $# -gt 0 ] && shift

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

# Print the candidate lines of one target as file:line:text
target_candidates() {
  local target=${1%%=*} path ranges
  path=${target%%:*}
  ranges=""
  [[ $target == *:* ]] && ranges=${target#*:}
  if [ ! -f "$path" ]; then
    echo "draw: FAIL, $path does not exist" >&2
    exit 1
  fi
  python3 dv/mutants/mutate.py candidates "$path" |
    awk -v ranges="$ranges" '
      BEGIN { count = split(ranges, parts, ",") }
      {
        rest = substr($0, index($0, ":") + 1)
        line = substr(rest, 1, index(rest, ":") - 1) + 0
        keep = (count == 0)
        for (k = 1; k <= count; k++) {
          split(parts[k], bounds, "-")
          if (line >= bounds[1] + 0 && line <= bounds[2] + 0) keep = 1
        }
        if (keep) print
      }'
}

# Draw one pool up to its size from its targets
draw_pool() {
  local pool=$1 size live need hit file rest line text new anchor unit target path
  local -A file_test=()
  shift

  # Take the tests that a target names for the rows of its file
  for target in "$@"; do
    path=${target%%=*}
    path=${path%%:*}
    if [ -n "${file_test[$path]+set}" ]; then
      echo "draw: FAIL, $path is named by two targets" >&2
      exit 1
    fi
    file_test[$path]=""
    [[ $target == *=* ]] && file_test[$path]=${target#*=}
  done
  size=$(awk -F'\t' -v pool="$pool" 'NR > 1 && $1 == pool { print $2 }' "$pools")
  if [ -z "$size" ]; then
    echo "draw: FAIL, pool $pool has no size in $pools" >&2
    exit 1
  fi

  # Count the live rows of the pool, which a draw tops up to its size
  live=$(awk -F'\t' -v pool="$pool" 'NR > 1 && $2 == pool && $8 !~ /^left/' "$table" | wc -l)
  need=$((size - live))
  echo "draw: $pool pool has $live live rows of $size, drawing $need with seed $seed"
  [ "$need" -gt 0 ] || return 0

  # Draw a fixed-seed sample of candidate lines not already in the table
  while IFS= read -r hit; do
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    text=${rest#*:}
    new=$(python3 dv/mutants/mutate.py pick "$text")
    anchor=$(python3 dv/mutants/mutate.py anchor "$file" "$line")
    unit=$(basename "$(dirname "$file")")
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t%s\n" "$next" "$pool" "$file" "$line" "$text" "$new" \
      "${file_test[$file]:-${unit_test[$unit]}}" "$anchor" >>"$table"
    echo "draw: m$(printf %02d "$next") $file:$line"
    next=$((next + 1))
  done < <(for target in "$@"; do target_candidates "$target"; done |
    python3 dv/mutants/mutate.py unused "$table" |
    shuf -n "$need" --random-source=<(yes "$seed"))
}

if [ $# -gt 0 ]; then
  pool=$1
  shift
  [ $# -gt 0 ] || { echo "draw: FAIL, pool $pool needs at least one target" >&2; exit 1; }
  draw_pool "$pool" "$@"
else
  # shellcheck disable=SC2046
  draw_pool control $(ls rtl/ctl/*.v rtl/wts/*.v rtl/out/*.v rtl/rx/*.v)
  # shellcheck disable=SC2046
  draw_pool data $(ls rtl/cal/*.v rtl/seed/*.v rtl/clus/*.v rtl/feat/*.v rtl/l1/*.v rtl/l23/*.v \
    rtl/exp/*.v)
fi
echo "draw: $((next - 1)) rows in $table"

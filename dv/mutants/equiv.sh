#!/usr/bin/env bash
# Prove mutant rows equivalent to the committed tree through their miters
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}/equiv
limit=${EQUIV_LIMIT:-1800}
ids=${*:-m04 m30}
status=0

mkdir -p "$work"
for id in $ids; do
  dir=$work/$id
  miter=dv/mutants/equiv/${id}_miter.sv
  rm -rf "$dir"
  mkdir -p "$dir/gold"
  if [ ! -f "$miter" ]; then
    echo "equiv: $id has no miter ($miter)"
    status=1
    continue
  fi
  git archive HEAD rtl | tar -xf - -C "$dir/gold"

  # Locate the row in the snapshot
  row=$(python3 dv/mutants/mutate.py rows "$table" "$dir/gold" | tr '\0' '\t' |
    awk -F'\t' -v id="$id" '{ for (i = 1; i <= NF; i += 7) if ($i == id) print $(i+1) "\t" $(i+2) }')
  file=${row%%$'\t'*}
  line=${row#*$'\t'}
  if [ -z "$row" ] || [ "$line" = gone ]; then
    echo "equiv: $id not found in the table or its line is gone"
    status=1
    continue
  fi

  # Apply the row to a copy of its file and rename the copy's module
  module=$(basename "$file" .v)
  mkdir -p "$dir/gate/$(dirname "$file")"
  cp "$dir/gold/$file" "$dir/gate/$file"
  old=$(sed -n "${line}p" "$dir/gold/$file")
  new=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$table")
  if ! python3 dv/mutants/mutate.py apply "$dir/gate" "$file" "$line" "$old" "$new"; then
    echo "equiv: $id could not be applied"
    status=1
    continue
  fi
  sed -i "s/^module $module\\b/module ${module}_gate/" "$dir/gate/$file"
  echo "equiv: $id, $module line $line, miter $miter"

  # Replace gold files by the row's proof stand-ins, which both sides share
  unit=$(dirname "$file")
  sources=""
  for source in $(cd "$dir/gold" && ls rtl/common/*.v "$unit"/*.v); do
    stand_in=dv/mutants/equiv/${id}_$(basename "$source")
    if [ -f "$stand_in" ]; then
      cp "$stand_in" "$dir/"
      sources="$sources $(basename "$stand_in")"
      echo "equiv: $id uses the stand-in $stand_in for $source"
    else
      sources="$sources gold/$source"
    fi
  done
  cp "$miter" "$dir/"

  # Flatten the miter into an AIGER file with one property per port comparison
  cat >"$dir/miter.ys" <<EOF
read -incdir gold/rtl/common
read -incdir gold/$unit
read -formal$sources gate/$file ${id}_miter.sv
prep -top miter_$id
async2sync
chformal -assume -early
setattr -mod -unset keep_hierarchy *
flatten
opt_clean
setundef -undriven -anyseq
opt -keepdc -fast
techmap
opt -keepdc -fast
dffunmap
aigmap
setundef -zero
write_aiger -I -B -zinit miter.aig
EOF
  echo "equiv: $id writing the miter"
  if ! (cd "$dir" && yosys -q -l yosys.log -s miter.ys) >/dev/null 2>&1; then
    echo "equiv: $id FAIL, yosys could not build the miter, log in $dir/yosys.log"
    status=1
    continue
  fi

  # Prove with signal correspondence, then the full sequential engines of dprove
  echo "equiv: $id proving with yosys-abc dprove, limit ${limit}s"
  (cd "$dir" && timeout "$limit" yosys-abc -c "read_aiger miter.aig; fold; orpos; strash; dprove -v") \
    >"$dir/abc.log" 2>&1
  rc=$?
  if grep -q "Networks are equivalent" "$dir/abc.log"; then
    echo "equiv: $id proved equivalent"
  elif grep -qiE "not equivalent|was asserted" "$dir/abc.log"; then
    echo "equiv: $id FAIL, a difference was found, log in $dir/abc.log"
    status=1
  else
    echo "equiv: $id FAIL, undecided (rc $rc), log in $dir/abc.log"
    status=1
  fi
done
exit $status

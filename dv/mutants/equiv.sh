#!/usr/bin/env bash
# Try an eqy equivalence proof of mutant rows against the committed tree
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}/equiv
ids=${*:-m04 m30}
status=0

mkdir -p "$work"
for id in $ids; do
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  git archive HEAD rtl | tar -xf - -C "$dir/gold"
  git archive HEAD rtl | tar -xf - -C "$dir/gate"

  # Locate the row in the snapshot and apply it to the gate copy
  row=$(python3 dv/mutants/mutate.py rows "$table" "$dir/gold" | tr '\0' '\t' |
    awk -F'\t' -v id="$id" '{ for (i = 1; i <= NF; i += 7) if ($i == id) print $(i+1) "\t" $(i+2) }')
  file=${row%%$'\t'*}
  line=${row#*$'\t'}
  if [ -z "$row" ] || [ "$line" = gone ]; then
    echo "equiv: $id not found in the table or its line is gone"
    status=1
    continue
  fi
  old=$(sed -n "${line}p" "$dir/gold/$file")
  new=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$table")
  python3 dv/mutants/mutate.py apply "$dir/gate" "$file" "$line" "$old" "$new" || {
    echo "equiv: $id could not be applied"
    status=1
    continue
  }
  module=$(basename "$file" .v)
  echo "equiv: $id, $module, line $line"

  # Read the unit and the common blocks on both sides, flattened below the mutated module
  unit_dir=$(dirname "$file")
  for side in gold gate; do
    printf "[%s]\n" "$side"
    printf "read_verilog -I %s/rtl/common -I %s/%s" "$side" "$side" "$unit_dir"
    printf " %s" "$dir/$side"/rtl/common/*.v "$dir/$side/$unit_dir"/*.v | sed "s#$dir/##g"
    printf "\nprep -top %s\nsetattr -mod -unset keep_hierarchy *\nflatten\n\n" "$module"
  done >"$dir/$id.eqy"
  printf "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n" >>"$dir/$id.eqy"
  (cd "$dir" && timeout "${EQUIV_LIMIT:-1800}" eqy -f -j 1 "$id.eqy") >"$dir/eqy.log" 2>&1
  rc=$?
  if grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "equiv: $id proved equivalent by eqy"
  else
    echo "equiv: $id not proved by eqy (rc $rc), unproved partitions:"
    grep -h "Could not prove\|ERROR" "$dir/eqy.log" | sed 's/^/equiv:   /' | head -20
    status=1
  fi

done
exit $status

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

  # Read the whole default build on both sides, flattened below the mutated module
  for side in gold gate; do
    printf "[%s]\n" "$side"
    printf "read_verilog -I %s/rtl/common -I %s/rtl/wts -I %s/rtl/exp" "$side" "$side" "$side"
    printf " %s" "$dir/$side"/rtl/*/*.v | sed "s#$dir/##g"
    printf "\nprep -top %s\nsetattr -mod -unset keep_hierarchy *\nflatten\n\n" "$module"
  done >"$dir/$id.eqy"
  printf "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n" >>"$dir/$id.eqy"
  (cd "$dir" && timeout "${EQUIV_LIMIT:-1800}" eqy -f -j 2 "$id.eqy") >"$dir/eqy.log" 2>&1
  rc=$?
  if grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "equiv: $id proved equivalent by eqy"
  else
    echo "equiv: $id not proved by eqy (rc $rc), unproved partitions:"
    grep -h "Could not prove\|ERROR" "$dir/eqy.log" | sed 's/^/equiv:   /' | head -20
    status=1
  fi

  # Run the miter of the row's module where one exists, which compares the outputs where
  # they are used instead of at every cycle
  miter=dv/mutants/equiv/${module}_miter
  if [ -f "$miter.sby" ]; then
    mkdir -p "$dir/miter/gate"
    cp -r "$dir/gold" "$dir/miter/gold"
    sed "s/^module $module /module ${module}_gate /" "$dir/gate/$file" >"$dir/miter/gate/${module}_gate.v"
    cp "$miter.sv" "$miter.sby" "$dir/miter/"
    (cd "$dir/miter" && timeout "${EQUIV_LIMIT:-1800}" sby -f -d run "$(basename "$miter").sby") \
      >"$dir/miter.log" 2>&1
    echo "equiv: $id miter of $module: $(cat "$dir/miter/run/status" 2>/dev/null || echo 'no status')"
  fi
done
exit $status

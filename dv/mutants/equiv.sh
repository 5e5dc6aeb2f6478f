#!/usr/bin/env bash
# Prove mutant rows equivalent to the committed tree through their miters
set -uo pipefail
cd "$(dirname "$0")/../.."
table=${EQUIV_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-build/mutants}/equiv
limit=${EQUIV_LIMIT:-1800}
ids=${*:-m04 m30 m37 m38}
borrowed=${EQUIV_MITER:-}
status=0

# Flatten one proof top into an AIGER file with one property per assertion, every register
# starting at zero, and print equivalent, different or undecided
prove() {
  local dir=$1 top=$2 name=$3 engines=$4 sources=$5 includes=$6 commands command attempt log rc start
  local verdict=undecided

  {
    for include in $includes; do
      echo "read -incdir $include"
    done
    cat <<EOF
read -formal $sources
prep -top $top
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
setundef -zero -init
write_aiger -I -B -zinit $name.aig
EOF
  } >"$dir/$name.ys"
  echo "equiv: $name writing the AIGER file" >&2
  start=$(date +%s)
  if ! (cd "$dir" && yosys -q -l "$name.yosys.log" -s "$name.ys") >/dev/null 2>&1; then
    echo "equiv: $name, yosys failed after $(($(date +%s) - start))s, log in $dir/$name.yosys.log" >&2
    echo undecided
    return
  fi
  echo "equiv: $name written in $(($(date +%s) - start))s" >&2

  # Try the engines in order, EQUIV_ENGINES alone when it is set, else the file's or dprove, until
  # one decides
  if [ -n "${EQUIV_ENGINES:-}" ]; then
    commands=("$EQUIV_ENGINES")
  elif [ -f "$engines" ]; then
    mapfile -t commands < <(grep -v '^[[:space:]]*\(#\|$\)' "$engines")
  else
    commands=("dprove -v")
  fi
  attempt=0
  for command in "${commands[@]}"; do
    attempt=$((attempt + 1))
    log=$dir/$name.abc_$attempt.log
    echo "equiv: $name attempt $attempt, yosys-abc $command, limit ${limit}s" >&2
    start=$(date +%s)
    (cd "$dir" && timeout "$limit" yosys-abc -c "read_aiger $name.aig; fold; orpos; strash; $command") \
      >"$log" 2>&1
    rc=$?
    if grep -q "Networks are equivalent" "$log"; then
      verdict=equivalent
    elif grep -qiE "not equivalent|was asserted" "$log"; then
      verdict=different
    fi
    echo "equiv: $name attempt $attempt ended after $(($(date +%s) - start))s (rc $rc), $verdict," \
      "log in $log" >&2
    [ "$verdict" = undecided ] || break
  done
  echo "$verdict"
}

mkdir -p "$work"
for id in $ids; do
  dir=$work/$id

  # Take another row's miter, engines, lemmas and stand-ins when EQUIV_MITER names one, which
  # shows whether they can find a fault that a bench kills
  proof=${borrowed:-$id}
  miter=dv/mutants/equiv/${proof}_miter.sv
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
  unit=$(dirname "$file")
  includes="gold/rtl/common gold/$unit"

  # Prove the row's lemmas on the original files first, because they justify its stand-ins
  originals=$(cd "$dir/gold" && ls rtl/common/*.v "$unit"/*.v | sed 's|^|gold/|')
  lemmas_proved=1
  for lemma in dv/mutants/equiv/"$proof"_lemma_*.sv; do
    [ -f "$lemma" ] || continue
    name=$(basename "$lemma" .sv)
    cp "$lemma" "$dir/"
    verdict=$(prove "$dir" "lemma_${name#"${proof}_lemma_"}" "$name" "dv/mutants/equiv/$name.abc" \
      "$(echo $originals) $name.sv" "$includes")
    if [ "$verdict" = equivalent ]; then
      echo "equiv: $id lemma $lemma proved"
    else
      echo "equiv: $id lemma $lemma not proved, $verdict"
      lemmas_proved=0
    fi
  done

  # Replace gold files by the row's proof stand-ins, which both sides share
  sources=""
  for source in $(cd "$dir/gold" && ls rtl/common/*.v "$unit"/*.v); do
    stand_in=dv/mutants/equiv/${proof}_$(basename "$source")
    if [ -f "$stand_in" ]; then
      cp "$stand_in" "$dir/"
      sources="$sources $(basename "$stand_in")"
      echo "equiv: $id uses the stand-in $stand_in for $source"
    else
      sources="$sources gold/$source"
    fi
  done
  cp "$miter" "$dir/"

  # Prove the miter, whose properties compare the ports of both sides
  verdict=$(prove "$dir" "miter_$proof" miter "dv/mutants/equiv/$proof.abc" \
    "$sources gate/$file ${proof}_miter.sv" \
    "$includes")
  case $verdict in
    equivalent)
      if [ "$lemmas_proved" = 1 ]; then
        echo "equiv: $id proved equivalent"
      else
        echo "equiv: $id FAIL, the miter holds but a lemma of its stand-ins was not proved"
        status=1
      fi
      ;;
    different)
      echo "equiv: $id FAIL, a difference was found"
      status=1
      ;;
    *)
      echo "equiv: $id FAIL, undecided"
      status=1
      ;;
  esac
done
exit $status

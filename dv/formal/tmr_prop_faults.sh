#!/usr/bin/env bash
# Planted faults of the protection cell against the register property checker
set -uo pipefail
cd "$(dirname "$0")/../.."
work=${BUILD:-build}/tmr_prop_faults
jobs=${JOBS:-2}

# Deliberate test bugs, tab-separated: file, old text, new text and the property that must fire
faults="aa_tmr_copy.v	assign value_next = (we & d) | (~we & voted);	assign value_next = (we & d) | (~we & copy_a);	p_repair
aa_tmr_reg.v	assign disagree = (copy0 ^ copy1) | (copy1 ^ copy2);	assign disagree = (copy0 ^ copy1);	p_counted
aa_tmr_reg.v	assign q = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);	assign q = copy0;	p_vote"

failed=0
index=0
while IFS=$'\t' read -r file old new property; do
  index=$((index + 1))
  dir=$work/fault$index
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  cp rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v "$dir/rtl/"

  # Apply the fault to the copy and make sure that it took
  OLD="$old" NEW="$new" python3 -c '
import os, sys
path = sys.argv[1]
text = open(path).read()
if text.count(os.environ["OLD"]) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"]))
' "$dir/rtl/$file" || { echo "tmr_prop faults: fault $index, line not found in $file"; failed=1; continue; }

  # Build the bench on the copy and expect the named property to fire
  echo "tmr_prop faults: fault $index in $file, expecting $property"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
      --x-initial unique -O2 -j "$jobs" --build-jobs "$jobs" -CFLAGS "-O2" -I"$dir/rtl" \
      "$dir"/rtl/*.v dv/bind/aa_tmr_reg_prop.sv dv/formal/aa_tmr_reg_tb.sv \
      --top-module aa_tmr_reg_tb -Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "tmr_prop faults: fault $index did not build, see $dir/build.log"
    failed=1
    continue
  fi
  "$dir/obj/tb" +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+100000 >"$dir/run.log" 2>&1
  fired=$(grep -c "u_tmr_prop\.$property" "$dir/run.log")
  if [ "$fired" -gt 0 ]; then
    echo "tmr_prop faults: fault $index caught, $property fired $fired times"
  else
    echo "tmr_prop faults: fault $index NOT caught, see $dir/run.log"
    failed=1
  fi
done <<<"$faults"

if [ "$failed" != 0 ]; then
  echo "tmr_prop faults: FAIL"
  exit 1
fi
echo "tmr_prop faults: PASS"

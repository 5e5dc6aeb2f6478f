#!/usr/bin/env bash
# Size define checks at elaboration
#
# Usage: size_checks.sh [unit:defines ...]
# Each argument is a layout size that must elaborate, for example
# "aa_seed:AA_NUM_CELLS=24 AA_SEED_BCAST=2". Every broken combination below must stop
# Verilator (lint and --binary), slang and Yosys with exactly the named check.
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}/size_checks
verilator=${VERILATOR:-verilator}
slang=${SLANG:-slang}
yosys=${YOSYS:-yosys}
mkdir -p "$build"

# Broken combinations: name, top module, defines, expected check
cases=(
  "seed_bcast|aa_seed|AA_SEED_BCAST=5|aa_error_AA_NUM_CELLS_not_a_multiple_of_AA_SEED_BCAST"
  "seed_beats|aa_seed|AA_SEED_BCAST=3|aa_error_AA_SEED_BCAST_gives_more_than_13_beats"
  "seed_cells|aa_seed|AA_NUM_CELLS=72 AA_NUM_LINKS=18 AA_ES_W=1296 AA_NBR_W=5184 AA_SEED_BCAST=6|aa_error_AA_NUM_CELLS_above_64_in_aa_seed"
  "seed_widths|aa_seed|AA_ES_W=432|aa_error_AA_ES_W_or_AA_NBR_W_not_sized_by_AA_NUM_CELLS_in_aa_seed"
  "cal_groups|aa_cal|AA_NUM_CELLS=20 AA_NUM_LINKS=5 AA_CODES_W=140 AA_ES_W=360|aa_error_AA_NUM_CELLS_not_a_multiple_of_8_in_aa_cal"
  "cal_widths|aa_cal|AA_CODES_W=112|aa_error_AA_CODES_W_or_AA_ES_W_not_sized_by_AA_NUM_CELLS_in_aa_cal"
  "clus_groups|aa_clus|AA_NUM_CELLS=12 AA_NUM_LINKS=3 AA_ES_W=216 AA_NBR_W=144 AA_RINGS_W=24|aa_error_AA_NUM_CELLS_not_a_multiple_of_8_in_aa_clus"
  "clus_count|aa_clus|AA_NUM_CELLS=64 AA_NUM_LINKS=16 AA_ES_W=1152 AA_NBR_W=4096 AA_RINGS_W=128|aa_error_AA_NUM_CELLS_above_63_in_aa_clus"
  "clus_links|aa_clus|AA_NUM_CELLS=8 AA_NUM_LINKS=4 AA_ES_W=144 AA_NBR_W=64 AA_RINGS_W=16|aa_error_AA_NUM_CELLS_not_4_cells_per_AA_NUM_LINKS_in_aa_clus"
  "clus_widths|aa_clus|AA_NUM_CELLS=8 AA_NUM_LINKS=2 AA_ES_W=144 AA_NBR_W=64|aa_error_AA_ES_W_AA_NBR_W_or_AA_RINGS_W_not_sized_by_AA_NUM_CELLS_in_aa_clus"
  "feat_moments|aa_feat|AA_FEAT_KEPT=1|aa_error_AA_FEAT_KEPT_keeps_none_of_features_4_to_8"
  "feat_kept|aa_feat|AA_FEAT_KEPT=33554431|aa_error_AA_FEAT_KEPT_has_bits_above_AA_NUM_FEAT"
  "feat_clusters|aa_feat|AA_FEAT_CLUSTERS=4|aa_error_AA_FEAT_CLUSTERS_outside_1_to_AA_NUM_CLUS"
  "feat_cells|aa_feat|AA_NUM_CELLS=72 AA_ES_W=1296 AA_RINGS_W=144|aa_error_AA_NUM_CELLS_above_64_in_aa_feat"
  "feat_features|aa_feat|AA_NUM_FEAT=20|aa_error_AA_NUM_FEAT_differs_from_AA_FEATS_W"
  "feat_widths|aa_feat|AA_NUM_CELLS=24 AA_ES_W=432|aa_error_AA_ES_W_or_AA_RINGS_W_not_sized_by_AA_NUM_CELLS_in_aa_feat"
  "l1_inputs|aa_l1|AA_L1_IN=20 AA_L1W_W=5120|aa_error_AA_L1_IN_differs_from_AA_FEATS_W"
  "l1_widths|aa_l1|AA_L1_N=4 AA_L1W_W=768|aa_error_AA_L1W_W_or_AA_L1_ACTS_W_not_sized_by_AA_L1_N"
  "l1_groups|aa_l1|AA_L1_N=5 AA_L1W_W=960 AA_L1_ACTS_W=50|aa_error_AA_L1_N_AA_L2_N_or_AA_HEAD_N_not_a_multiple_of_the_requantization_groups"
  "l23_inputs|aa_l23|AA_L2_IN=28 AA_L2W_W=3584|aa_error_AA_L2_IN_differs_from_AA_L1_ACTS_W"
  "l23_head|aa_l23|AA_HEAD_IN=8 AA_HW_W=256|aa_error_AA_HEAD_IN_differs_from_AA_L2_N"
  "l23_widths|aa_l23|AA_L2_N=2 AA_L2W_W=512 AA_HEAD_IN=2 AA_HW_W=64|aa_error_AA_L2W_W_AA_L2_ACTS_W_or_AA_HW_W_not_sized_by_the_counts"
  "l23_beats|aa_l23|AA_L1_N=30 AA_L1_ACTS_W=300 AA_L2_IN=30 AA_L2W_W=3840|aa_error_AA_L1_IN_AA_L2_IN_or_AA_HEAD_IN_not_a_multiple_of_the_beats"
  "l23_parts|aa_l23|AA_L2_N=12 AA_HEAD_IN=12 AA_L2W_W=3072 AA_L2_ACTS_W=120 AA_HW_W=384|aa_error_AA_L1_IN_AA_L2_IN_or_AA_HEAD_IN_gives_lanes_past_8_not_a_multiple_of_8"
  "wts_counts|aa_wts|AA_WTS_L2_N=17|aa_error_AA_WTS_counts_outside_1_to_the_shared_sizes"
  "wts_head_pos|aa_wts|AA_WTS_HEAD_N=2 AA_WTS_HEAD_POS=3|aa_error_AA_WTS_counts_outside_1_to_the_shared_sizes"
  "wts_head_low|aa_wts|AA_WTS_HEAD_POS=1|aa_error_AA_WTS_counts_outside_1_to_the_shared_sizes"
  "rx_links|aa_rx|AA_NUM_LINKS=6|aa_error_AA_NUM_LINKS_differs_from_AA_LINKS_W_and_AA_DELAYS_W"
  "rx_codes|aa_rx|AA_CODES_W=320|aa_error_AA_CODES_W_not_sized_by_AA_NUM_LINKS_in_aa_rx"
  "top_wts|aa_top|AA_WTS_CAL_CELLS=1 AA_WTS_NBR_ROWS=1 AA_WTS_FEAT_N=1 AA_WTS_L1_N=1 AA_WTS_L1_IN=2 AA_WTS_L2_N=1 AA_WTS_L2_IN=1 AA_WTS_HEAD_N=1 AA_WTS_HEAD_POS=1 AA_WTS_HEAD_IN=1|aa_error_AA_WTS_defines_set_in_a_top_level_build"
  "top_layers|aa_top|AA_L2_N=8 AA_HEAD_IN=8 AA_L2W_W=2048 AA_L2_ACTS_W=80 AA_HW_W=256|aa_error_AA_L1_N_AA_L2_N_or_AA_HEAD_IN_differs_from_the_bank_map"
  "top_feat_clusters|aa_top|AA_FEAT_CLUSTERS=1|aa_error_AA_FEAT_CLUSTERS_set_in_a_top_level_build"
  "top_feat_kept|aa_top|AA_FEAT_KEPT=65|aa_error_AA_FEAT_KEPT_set_in_a_top_level_build"
)

# Supported sizes: every unit at the block size, then the layout sizes given as arguments
supported=(aa_rx: aa_cal: aa_seed: aa_clus: aa_feat: aa_l1: aa_l23: aa_wts: "$@")

# Source list of a top module: the whole design for aa_top, else the shared blocks and the unit
list=$(awk 'function rd(f,  l){while((getline l < f)>0){if(l ~ /^-f /){rd(substr(l,4))}else{print l}}} BEGIN{rd("rtl/aa_top.f")}')
[ -n "$list" ] || { echo "size-checks: cannot read rtl/aa_top.f, FAIL"; exit 1; }
incdirs=$(echo "$list" | sed -n 's/^+incdir+//p')
sources() {
  if [ "$1" = aa_top ]; then
    echo "$list" | grep '\.v$'
  else
    echo "$list" | grep -E "^rtl/(common|${1#aa_})/.*\.v$"
  fi
}

# Run one tool and keep its log, returning its exit status
run_tool() {
  local log=$1
  shift
  "$@" >"$log" 2>&1
}

# Run the four front ends on a top module and defines, writing one log each
run_all() {
  local tag=$1 top=$2 defines=$3 binary=$4 files vdefs sdefs
  files=$(sources "$top" | tr '\n' ' ')
  vdefs=$(for d in $defines; do printf ' +define+%s' "$d"; done)
  sdefs=$(for d in $defines; do printf ' -D %s' "$d"; done)
  local vinc sinc
  vinc=$(for d in $incdirs; do printf ' -I%s' "$d"; done)
  sinc=$(for d in $incdirs; do printf ' -I %s' "$d"; done)
  # shellcheck disable=SC2086
  run_tool "$build/$tag.lint.log" "$verilator" --lint-only -Wall $vinc $vdefs rtl/lint/waivers.vlt $files \
    --top-module "$top"
  echo $? >"$build/$tag.lint.rc"
  if [ "$binary" = 1 ]; then
    rm -rf "$build/$tag.obj"
    # shellcheck disable=SC2086
    run_tool "$build/$tag.binary.log" "$verilator" --binary --timing --assert -Wall -Wno-fatal -j 2 \
      --build-jobs 2 $vinc $vdefs $files --top-module "$top" -Mdir "$build/$tag.obj"
    echo $? >"$build/$tag.binary.rc"
  fi
  # shellcheck disable=SC2086
  run_tool "$build/$tag.slang.log" "$slang" --std 1364-2005 -q $sinc $sdefs $files --top "$top"
  echo $? >"$build/$tag.slang.rc"
  # Yosys as make elab runs it, which writes the front-end messages to its log only
  run_tool "$build/$tag.yosys.out" "$yosys" -q -l "$build/$tag.yosys.log" \
    -p "read_slang --std 1364-2005 $sinc $sdefs $files --top $top"
  echo $? >"$build/$tag.yosys.rc"
}

failures=0

# Supported sizes must pass every front end and name no check
for entry in "${supported[@]}"; do
  top=${entry%%:*}
  defines=${entry#*:}
  tag=ok_${top}_$(echo "$defines" | md5sum | cut -c1-8)
  echo "size-checks: supported $top ${defines:-(block size)}"
  run_all "$tag" "$top" "$defines" 0
  for tool in lint slang yosys; do
    rc=$(cat "$build/$tag.$tool.rc")
    named=$(grep -o 'aa_error_[A-Za-z0-9_]*' "$build/$tag.$tool.log" | sort -u | tr '\n' ' ')
    if [ "$rc" = 0 ] && [ -z "$named" ]; then
      echo "  $tool: passes"
    else
      echo "  $tool: exit $rc ${named:+naming $named}, FAIL (log $build/$tag.$tool.log)"
      failures=$((failures + 1))
    fi
  done
done

# Broken combinations must stop every front end on their own check alone
for entry in "${cases[@]}"; do
  IFS='|' read -r name top defines expected <<<"$entry"
  echo "size-checks: $name, $top with $defines"
  run_all "$name" "$top" "$defines" 1
  for tool in lint binary slang yosys; do
    rc=$(cat "$build/$name.$tool.rc")
    named=$(grep -o 'aa_error_[A-Za-z0-9_]*' "$build/$name.$tool.log" | sort -u | tr '\n' ' ')
    if [ "$rc" != 0 ] && [ "$named" = "$expected " ]; then
      echo "  $tool: stops on $expected"
    else
      echo "  $tool: exit $rc, named '${named}', expected $expected, FAIL (log $build/$name.$tool.log)"
      failures=$((failures + 1))
    fi
  done
done

total=$(( ${#supported[@]} * 3 + ${#cases[@]} * 4 ))
if [ "$failures" = 0 ]; then
  echo "size-checks: ${#supported[@]} supported sizes and ${#cases[@]} broken combinations, $total tool runs, PASS"
else
  echo "size-checks: $failures of $total tool runs wrong, FAIL"
  exit 1
fi

#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
root=$PWD
case ${BUILD:-build} in
  /*) build=$BUILD/syn ;;
  *) build=$root/${BUILD:-build}/syn ;;
esac
stage=2_1_floorplan

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

# run, top module, file list, modules taken as abstracts
table="
lane_pll      lds_pll_lane  rtl/lds_l8.f -
lane_bps      lds_bps_lane  rtl/lds_l8.f -
lane_foe      lds_foe_lane  rtl/lds_l8.f -
lane_slip     lds_slip_lane rtl/lds_l8.f -
lane_headphase lds_headphase_lane rtl/lds_l8.f -
lane_skew     lds_skew_slice rtl/lds_l8.f -
lane_demap    lds_demap_slice rtl/lds_l8.f -
lane_fsync    lds_fsync_lane rtl/lds_l8.f -
lane_xpose_in lds_xpose_in_bank rtl/lds_l8.f -
lane_xpose_out lds_xpose_out_bank rtl/lds_l8.f -
lane_xpose_side lds_xpose_side rtl/lds_l8.f -
regs          lds_regs      rtl/lds_l8.f -
fsync         lds_fsync     rtl/lds_l8.f lds_fsync_lane
foe           lds_foe       rtl/lds_l8.f -
xpose_in      lds_xpose_in  rtl/lds_l8.f lds_xpose_in_bank
pll           lds_pll       rtl/lds_l8.f lds_pll_lane,lds_headphase_lane
iqest         lds_iqest     rtl/lds_l8.f -
bps           lds_bps       rtl/lds_l8.f lds_bps_lane
slip          lds_slip      rtl/lds_l8.f -
xpose_out     lds_xpose_out rtl/lds_l8.f lds_xpose_out_bank,lds_xpose_side
skew          lds_skew      rtl/lds_l8.f lds_skew_slice
demap         lds_demap     rtl/lds_l8.f lds_demap_slice
mon           lds_mon       rtl/lds_l8.f -
top_l8        lds_top       rtl/lds_l8.f lds_pll_lane,lds_bps_lane,lds_headphase_lane,lds_skew_slice,lds_demap_slice,lds_fsync_lane,lds_xpose_in_bank,lds_xpose_out_bank,lds_xpose_side
top_l8_units  lds_top       rtl/lds_l8.f lds_regs,lds_mon,lds_fsync,lds_foe,lds_xpose_in,lds_pll,lds_bps,lds_slip,lds_xpose_out,lds_skew,lds_demap
full_regs     lds_regs      rtl/lds.f    -
full_fsync    lds_fsync     rtl/lds.f    lds_fsync_lane
full_foe      lds_foe       rtl/lds.f    lds_foe_lane
full_xpose_in  lds_xpose_in  rtl/lds.f    lds_xpose_in_bank
full_pll       lds_pll       rtl/lds.f    lds_pll_lane,lds_headphase_lane
full_bps       lds_bps       rtl/lds.f    lds_bps_lane
full_slip      lds_slip      rtl/lds.f    lds_slip_lane
full_xpose_out lds_xpose_out rtl/lds.f    lds_xpose_out_bank,lds_xpose_side
full_skew      lds_skew      rtl/lds.f    lds_skew_slice
full_demap     lds_demap     rtl/lds.f    lds_demap_slice
full_mon      lds_mon       rtl/lds.f    -
full          lds_top       rtl/lds.f    lds_regs,lds_mon,lds_fsync,lds_foe,lds_xpose_in,lds_pll,lds_bps,lds_slip,lds_xpose_out,lds_skew,lds_demap
"

l8_runs="lane_pll lane_bps lane_headphase lane_skew lane_demap lane_fsync lane_xpose_in lane_xpose_out lane_xpose_side regs fsync foe xpose_in pll iqest bps slip xpose_out skew demap mon top_l8"
full_runs="lane_pll lane_bps lane_foe lane_slip lane_headphase lane_skew lane_demap lane_fsync lane_xpose_in lane_xpose_out lane_xpose_side
  full_regs full_fsync full_foe full_xpose_in full_pll full_bps full_slip
  full_xpose_out full_skew full_demap full_mon full"

case "${SYN_RUNS:-l8}" in
  l8) runs=$l8_runs ;;
  full) runs=$full_runs ;;
  *) runs=$SYN_RUNS ;;
esac

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL synth (FLOW_HOME does not point to OpenROAD-flow-scripts)"
  exit 1
fi

field() {
  awk -v key="$2" '$1 == key { print $2 }' "$1"
}

# lanes do not depend on LANES, so both sizes share their abstracts
lane_abstract_dir=$build/abstract/lanes
mkdir -p "$lane_abstract_dir"

summary=$build/report_$(echo "${SYN_RUNS:-l8}" | tr ' ' '_').txt
{
  echo "commit $(git rev-parse --short HEAD)"
  if [ -n "$(git status --porcelain -- rtl syn)" ]; then
    echo "rtl and syn differ from the commit"
  fi
  echo
  printf "%-15s %10s %12s %7s %10s %s\n" run cells area_um2 macros slack_ps result
} > "$summary"
status=0

for run in $runs; do
  row=$(echo "$table" | awk -v run="$run" '$1 == run')
  if [ -z "$row" ]; then
    echo "FAIL synth/$run (no such run)"
    status=1
    continue
  fi
  read -r _ module list abstracts <<< "$row"
  abstracts=${abstracts//,/ }
  [ "$abstracts" = "-" ] && abstracts=""

  size_abstract_dir=$build/abstract/$(basename "$list" .f)
  mkdir -p "$size_abstract_dir"
  case "$run" in
    lane_*) own_dir=$lane_abstract_dir ;;
    *) own_dir=$size_abstract_dir ;;
  esac

  missing=""
  for child in $abstracts; do
    for ext in lib lef txt; do
      if [ ! -s "$size_abstract_dir/$child.$ext" ] && [ ! -s "$lane_abstract_dir/$child.$ext" ]; then
        missing="$missing $child.$ext"
      fi
    done
  done
  if [ -n "$missing" ]; then
    echo "FAIL synth/$run (abstracts missing:$missing)"
    status=1
    continue
  fi

  # lane and unit abstracts sit in two folders, so link both into one
  work=$build/$run
  mkdir -p "$work/abstract"
  for child in $abstracts; do
    for ext in lib lef txt; do
      if [ -s "$size_abstract_dir/$child.$ext" ]; then
        ln -sf "$size_abstract_dir/$child.$ext" "$work/abstract/$child.$ext"
      else
        ln -sf "$lane_abstract_dir/$child.$ext" "$work/abstract/$child.$ext"
      fi
    done
  done

  orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/block/config.mk" WORK_HOME="$work"
    NUM_CORES="${NUM_CORES:-3}" LDS_RUN="$run" LDS_MODULE="$module" LDS_LIST="$list"
    LDS_ABSTRACTS="$abstracts" LDS_ABSTRACT_DIR="$work/abstract")

  start=$(date +%s)
  if ! "${orfs[@]}" "$stage" > "$work/flow.log" 2>&1; then
    echo "FAIL synth/$run (see $work/flow.log)"
    status=1
    continue
  fi

  if ! LDS_STAGE=$stage LDS_REPORT=$work/summary.txt LDS_PATHS=$work/worst_path.rpt \
    LDS_ABSTRACTS="$abstracts" "${orfs[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" \
    RUN_LOG_NAME_STEM=lds_timing >> "$work/flow.log" 2>&1; then
    echo "FAIL synth/$run (timing report, see $work/flow.log)"
    status=1
    continue
  fi

  # totals over the abstracted blocks, from their own runs
  cells=$(field "$work/summary.txt" cells)
  area=$(field "$work/summary.txt" area_um2)
  macros=$(field "$work/summary.txt" macros)
  slack=$(field "$work/summary.txt" worst_setup_slack_ps)
  worst_child=""
  while read -r _ child count; do
    child_cells=$(field "$work/abstract/$child.txt" total_cells)
    child_area=$(field "$work/abstract/$child.txt" total_area_um2)
    child_macros=$(field "$work/abstract/$child.txt" total_macros)
    child_slack=$(field "$work/abstract/$child.txt" total_worst_setup_slack_ps)
    cells=$((cells + count * child_cells))
    macros=$((macros + count * child_macros))
    area=$(awk -v a="$area" -v n="$count" -v b="$child_area" 'BEGIN { printf "%.1f", a + n * b }')
    if [ -z "$worst_child" ] || awk -v a="$child_slack" -v b="$worst_child" 'BEGIN { exit !(a < b) }'; then
      worst_child=$child_slack
    fi
  done < <(awk '$1 == "abstract"' "$work/summary.txt")
  total_slack=$slack
  if [ -n "$worst_child" ] && awk -v a="$worst_child" -v b="$slack" 'BEGIN { exit !(a < b) }'; then
    total_slack=$worst_child
  fi
  {
    echo "total_cells $cells"
    echo "total_area_um2 $area"
    echo "total_macros $macros"
    echo "total_worst_setup_slack_ps $total_slack"
    echo "runtime_s $(($(date +%s) - start))"
  } >> "$work/summary.txt"

  if awk -v v="$total_slack" 'BEGIN { exit !(v ~ /^-?[0-9.]+$/ && v >= 0) }'; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  if [ "$module" != lds_top ]; then
    cp "$work/summary.txt" "$own_dir/$module.txt"
    if ! LDS_STAGE=$stage LDS_ABSTRACT_OUT="$own_dir" "${orfs[@]}" run \
      RUN_SCRIPT="$root/syn/write_abstract.tcl" RUN_LOG_NAME_STEM=lds_abstract \
      >> "$work/flow.log" 2>&1; then
      echo "FAIL synth/$run (abstract, see $work/flow.log)"
      rm -f "$own_dir/$module.txt"
      status=1
      continue
    fi
  fi

  echo "$result synth/$run slack ${total_slack} ps, ${cells} cells, ${area} um2, ${macros} macros"
  printf "%-15s %10s %12s %7s %10s %s\n" "$run" "$cells" "$area" "$macros" "$total_slack" \
    "$result" >> "$summary"
done

echo "report in $summary"
exit $status

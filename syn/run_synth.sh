#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
root=$PWD
build=$root/${BUILD:-build}/syn
runs=${SYN_RUNS:-lane_pll lane_bps}
stage=2_1_floorplan

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL synth (FLOW_HOME does not point to OpenROAD-flow-scripts)"
  exit 1
fi

mkdir -p "$build"
if [ -z "${SYN_RUNS:-}" ]; then
  summary=$build/report.txt
else
  summary=$build/report_$(echo $runs | tr ' ' '_').txt
fi
{
  echo "commit $(git rev-parse --short HEAD)"
  if [ -n "$(git status --porcelain -- rtl syn)" ]; then
    echo "rtl and syn differ from the commit"
  fi
  echo
} > "$summary"
status=0

for run in $runs; do
  config=$root/syn/$run/config.mk
  work=$build/$run
  if [ ! -f "$config" ]; then
    echo "FAIL synth/$run (no $config)"
    status=1
    continue
  fi
  mkdir -p "$work"
  orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
    NUM_CORES="${NUM_CORES:-$(nproc)}")

  if ! "${orfs[@]}" "$stage" > "$work/flow.log" 2>&1; then
    echo "FAIL synth/$run (see $work/flow.log)"
    status=1
    continue
  fi

  if ! LDS_STAGE=$stage LDS_REPORT=$work/summary.txt LDS_PATHS=$work/worst_path.rpt \
    "${orfs[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=lds_timing \
    >> "$work/flow.log" 2>&1; then
    echo "FAIL synth/$run (timing report, see $work/flow.log)"
    status=1
    continue
  fi

  {
    echo "[$run]"
    cat "$work/summary.txt"
    echo
  } >> "$summary"
  slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$work/summary.txt")
  cells=$(awk '$1 == "cells" { print $2 }' "$work/summary.txt")
  area=$(awk '$1 == "area_um2" { print $2 }' "$work/summary.txt")
  if awk -v v="$slack" 'BEGIN { exit !(v ~ /^-?[0-9.]+$/ && v >= 0) }'; then
    echo "PASS synth/$run slack ${slack} ps, ${cells} cells, ${area} um2"
  else
    echo "FAIL synth/$run slack ${slack} ps, ${cells} cells, ${area} um2"
    status=1
  fi
done

echo "report in $summary"
exit $status

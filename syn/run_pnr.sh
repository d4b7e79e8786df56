#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
root=$PWD
run=${PNR_RUN:-l8}
config=$root/syn/$run/config.mk
work=$root/${BUILD:-build}/syn/$run

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr (FLOW_HOME does not point to OpenROAD-flow-scripts)"
  exit 1
fi

mkdir -p "$work"
orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-$(nproc)}")

if ! "${orfs[@]}" finish > "$work/pnr.log" 2>&1; then
  echo "FAIL pnr/$run (see $work/pnr.log)"
  exit 1
fi

summary=$work/final.txt
if ! LDS_STAGE=6_final LDS_REPORT=$summary LDS_PATHS=$work/final_path.rpt \
  "${orfs[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=lds_final \
  >> "$work/pnr.log" 2>&1; then
  echo "FAIL pnr/$run (timing report, see $work/pnr.log)"
  exit 1
fi

# router violations
drc_report=$work/reports/asap7/$run/base/5_route_drc.rpt
violations=0
if [ -s "$drc_report" ]; then
  violations=$(grep -c "violation type" "$drc_report")
fi
echo "route_drc_violations $violations" >> "$summary"

status=0
check() {
  local name=$1
  local value
  value=$(awk -v key="$name" '$1 == key { print $2 }' "$summary")
  if [ -z "$value" ] || awk -v v="$value" 'BEGIN { exit !(v !~ /^-?[0-9.]+$/) }'; then
    echo "FAIL pnr/$run $name missing"
    status=1
  elif [ "$2" = "nonnegative" ] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
    echo "FAIL pnr/$run $name $value"
    status=1
  elif [ "$2" = "zero" ] && [ "$value" != "0" ]; then
    echo "FAIL pnr/$run $name $value"
    status=1
  fi
}

for corner in WC BC; do
  check "setup_slack_ps_$corner" nonnegative
  check "hold_slack_ps_$corner" nonnegative
done
check unrouted_nets zero
check route_drc_violations zero

if [ $status -eq 0 ]; then
  echo "PASS pnr/$run"
fi
echo "report in $summary"
exit $status

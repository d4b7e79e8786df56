#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
root=$PWD
build=$root/${BUILD:-build}/pnr

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

# run, top module; every run takes the LANES = 8 build and syn/block/config.mk
table="
lane_pll  lds_pll_lane
lane_foe  lds_foe_lane
lane_slip lds_slip_lane
regs      lds_regs
mon       lds_mon
iqest     lds_iqest
xpose_in  lds_xpose_in
slip      lds_slip
"
runs=${PNR_RUNS:-lane_pll lane_foe lane_slip regs mon iqest xpose_in slip}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr (FLOW_HOME does not point to OpenROAD-flow-scripts)"
  exit 1
fi

mkdir -p "$build"
report=$build/report_$(echo "$runs" | tr -s ' ' '_').txt
{
  echo "commit $(git rev-parse --short HEAD)"
  if [ -n "$(git status --porcelain -- rtl syn)" ]; then
    echo "rtl and syn differ from the commit"
  fi
  echo
  printf "%-9s %7s %9s %5s %9s %9s %9s %9s %8s %s\n" run cells unrouted drc setup_wc hold_wc \
    setup_bc hold_bc time_s result
} > "$report"
status=0

for run in $runs; do
  module=$(echo "$table" | awk -v run="$run" '$1 == run { print $2 }')
  if [ -z "$module" ]; then
    echo "FAIL pnr/$run (no such run)"
    status=1
    continue
  fi

  work=$build/$run
  mkdir -p "$work"
  orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/block/config.mk" WORK_HOME="$work"
    NUM_CORES="${NUM_CORES:-$(nproc)}" LDS_RUN="$run" LDS_MODULE="$module" LDS_LIST=rtl/lds_l8.f
    LDS_ABSTRACTS= LDS_ABSTRACT_DIR="$work")

  start=$(date +%s)
  if ! "${orfs[@]}" finish > "$work/pnr.log" 2>&1; then
    echo "FAIL pnr/$run (see $work/pnr.log)"
    printf "%-9s %7s %9s %5s %9s %9s %9s %9s %8s %s\n" "$run" - - - - - - - \
      "$(($(date +%s) - start))" FAIL >> "$report"
    status=1
    continue
  fi

  summary=$work/final.txt
  if ! LDS_STAGE=6_final LDS_REPORT=$summary LDS_PATHS=$work/final_path.rpt \
    "${orfs[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=lds_final \
    >> "$work/pnr.log" 2>&1; then
    echo "FAIL pnr/$run (timing report, see $work/pnr.log)"
    status=1
    continue
  fi

  # the router's report lists each violation, and its log gives the count after every pass
  drc_report=$work/reports/asap7/$run/base/5_route_drc.rpt
  route_log=$work/logs/asap7/$run/base/5_2_route.log
  if [ -f "$drc_report" ]; then
    violations=$(grep -c "violation type" "$drc_report")
  else
    violations=$(awk '/Number of violations =/ { count = $NF } END { sub(/\.$/, "", count); print count }' \
      "$route_log")
  fi
  echo "route_drc_violations ${violations:-missing}" >> "$summary"
  echo "runtime_s $(($(date +%s) - start))" >> "$summary"

  result=PASS
  failures=""
  check() {
    local value
    value=$(awk -v key="$1" '$1 == key { print $2 }' "$summary")
    if [ -z "$value" ] || awk -v v="$value" 'BEGIN { exit !(v !~ /^-?[0-9.]+$/) }'; then
      failures="$failures $1 missing"
    elif [ "$2" = nonnegative ] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
      failures="$failures $1 $value"
    elif [ "$2" = zero ] && [ "$value" != 0 ]; then
      failures="$failures $1 $value"
    fi
  }
  for corner in WC BC; do
    check "setup_slack_ps_$corner" nonnegative
    check "hold_slack_ps_$corner" nonnegative
  done
  check unrouted_nets zero
  check route_drc_violations zero

  # routed netlist from unknown state through reset in icarus
  gate_list=dv/gate/${module}_gate_tb.f
  if [ -f "$gate_list" ]; then
    cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
    if iverilog -g2012 -o "$work/gate.vvp" -c "$gate_list" \
      "$work/results/asap7/$run/base/6_final.v" "$cells_dir"/asap7sc7p5t_*_RVT_*.v \
      "$cells_dir/empty.v" > "$work/gate.log" 2>&1 &&
      vvp -n "$work/gate.vvp" >> "$work/gate.log" 2>&1 &&
      grep -q "^PASS" "$work/gate.log" && ! grep -q "^FAIL" "$work/gate.log"; then
      echo "gate_reset pass" >> "$summary"
    else
      echo "gate_reset fail" >> "$summary"
      failures="$failures gate_reset (see $work/gate.log)"
    fi
  fi
  if [ -n "$failures" ]; then
    result=FAIL
    status=1
    echo "FAIL pnr/$run ($(echo "$failures" | sed 's/^ //'))"
  else
    echo "PASS pnr/$run"
  fi

  value() {
    awk -v key="$1" '$1 == key { print $2 }' "$summary"
  }
  printf "%-9s %7s %9s %5s %9s %9s %9s %9s %8s %s\n" "$run" "$(value cells)" \
    "$(value unrouted_nets)" "$(value route_drc_violations)" "$(value setup_slack_ps_WC)" \
    "$(value hold_slack_ps_WC)" "$(value setup_slack_ps_BC)" "$(value hold_slack_ps_BC)" \
    "$(value runtime_s)" "$result" >> "$report"
done

echo "report in $report"
exit $status

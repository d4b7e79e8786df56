#!/usr/bin/env bash
set -u

# read whole before it runs, so that an edit of this file cannot reach a run in progress
{
cd "$(dirname "$0")/.."
root=$PWD
case ${BUILD:-build} in
  /*) build=$BUILD/pnr ;;
  *) build=$root/${BUILD:-build}/pnr ;;
esac

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

# run, top module, runs placed as macros; every run takes the LANES = 8 build and
# syn/block/config.mk. a run that another run places is laid out as a block (LDS_MACRO), and its
# abstract is written after it passes. the table lists every child before its parent.
table="
lane_pll        lds_pll_lane        -
lane_bps        lds_bps_lane        -
lane_foe        lds_foe_lane        -
lane_slip       lds_slip_lane       -
lane_headphase  lds_headphase_lane  -
lane_xpose_in   lds_xpose_in_bank   -
lane_xpose_out  lds_xpose_out_bank  -
lane_xpose_side lds_xpose_side      -
lane_fsync      lds_fsync_lane      -
lane_demap      lds_demap_slice     -
fsync_chain_head lds_fsync_chain_head -
fsync_chain_body lds_fsync_chain_body -
fsync_check     lds_fsync_check     -
regs            lds_regs            -
mon             lds_mon             -
iqest           lds_iqest           -
pll_seed        lds_pll_seed        -
headphase_pair  lds_headphase_pair  -
headphase_angle lds_headphase_angle -
xpose_in        lds_xpose_in        -
slip            lds_slip            -
xpose_out       lds_xpose_out       lane_xpose_out,lane_xpose_side
foe_product     lds_foe_product     -
foe_weight      lds_foe_weight      -
foe_update      lds_foe_update      -
foe             lds_foe             lane_foe,foe_product,foe_weight,foe_update
demap           lds_demap           lane_demap
fsync           lds_fsync           lane_fsync,fsync_chain_head,fsync_chain_body,fsync_check
skew_fir        lds_skew_fir        -
skew_lms        lds_skew_lms        -
skew            lds_skew            skew_fir,skew_lms
pll             lds_pll             lane_pll,iqest,pll_seed,headphase_pair,headphase_angle
bps             lds_bps             lane_bps
"
runs=${PNR_RUNS:-$(echo "$table" | awk 'NF { print $1 }' | tr '\n' ' ')}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr (FLOW_HOME does not point to OpenROAD-flow-scripts)"
  exit 1
fi

field() {
  awk -v key="$2" '$1 == key { print $2 }' "$1"
}

# last stage whose database the flow wrote
stage_reached() {
  local stage
  for stage in 6_final 5_route 5_2_route 5_1_grt 4_cts 3_place 2_floorplan 1_synth; do
    if [ -f "$1/$stage.odb" ]; then
      echo "$stage"
      return
    fi
  done
  echo none
}

mkdir -p "$build"
status=0

for run in $runs; do
  module=$(echo "$table" | awk -v run="$run" '$1 == run { print $2 }')
  children=$(echo "$table" | awk -v run="$run" '$1 == run && $3 != "-" { gsub(",", " ", $3); print $3 }')
  macro=0
  if echo "$table" | awk -v run="$run" '{ n = split($3, c, ","); for (i = 1; i <= n; i++) if (c[i] == run) found = 1 } END { exit !found }'; then
    macro=1
  fi
  if [ -z "$module" ]; then
    echo "FAIL pnr/$run (no such run)"
    status=1
    continue
  fi

  work=$build/$run
  results=$work/results/asap7/$run/base
  summary=$work/final.txt
  # PNR_KEEP=1 continues from the stages of an earlier run of the same tree, and its wall time
  # adds to the earlier one
  earlier_s=0
  if [ "${PNR_KEEP:-0}" = 1 ] && [ -f "$work/status.txt" ]; then
    earlier_s=$(field "$work/status.txt" runtime_s)
  else
    rm -rf "$work"
  fi
  mkdir -p "$work"
  rm -f "$summary" "$work/gate.log"
  {
    echo "commit $(git rev-parse --short HEAD)"
    if [ -n "$(git status --porcelain -- rtl syn dv/gate)" ]; then
      echo "tree differs_from_commit"
    fi
  } > "$work/status.txt"

  # routed children, as abstracts at both corners and as netlists for the reset check
  child_modules=""
  child_netlists=()
  missing=""
  mkdir -p "$work/abstract"
  clock_delays=$work/abstract/clock_delays.txt
  : > "$clock_delays"
  for child in $children; do
    child_module=$(echo "$table" | awk -v run="$child" '$1 == run { print $2 }')
    child_results=$build/$child/results/asap7/$child/base
    if [ "$(field "$build/$child/status.txt" result 2> /dev/null)" != PASS ]; then
      missing="$missing $child"
      continue
    fi
    for file in "$child_module.lef" "${child_module}_WC.lib" "${child_module}_BC.lib" 6_final.v; do
      if [ ! -s "$child_results/$file" ]; then
        missing="$missing $child/$file"
      fi
    done
    for corner in WC BC; do
      delay=$(field "$build/$child/final.txt" "earliest_flop_ps_$corner" 2> /dev/null)
      if [ -z "$delay" ]; then
        missing="$missing $child/earliest_flop_ps_$corner"
      fi
      echo "$child_module $corner $delay" >> "$clock_delays"
    done
    ln -sf "$child_results/$child_module.lef" "$work/abstract/$child_module.lef"
    ln -sf "$child_results/${child_module}_WC.lib" "$work/abstract/$child_module.lib"
    ln -sf "$child_results/${child_module}_BC.lib" "$work/abstract/${child_module}_BC.lib"
    child_modules="$child_modules $child_module"
    child_netlists+=("$child_results/6_final.v")
  done
  if [ -n "$missing" ]; then
    echo "result FAIL" >> "$work/status.txt"
    echo "FAIL pnr/$run (children not passed or without abstract:$missing)"
    status=1
    continue
  fi

  orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/block/config.mk" WORK_HOME="$work"
    NUM_CORES="${NUM_CORES:-$(nproc)}" LDS_RUN="$run" LDS_MODULE="$module" LDS_LIST=rtl/lds_l8.f
    LDS_ABSTRACTS="$(echo $child_modules)" LDS_ABSTRACT_DIR="$work/abstract"
    LDS_CLOCK_DELAYS="$clock_delays" LDS_MACRO=$macro
    LDS_PARENT=$([ -n "$children" ] && echo 1 || echo 0))


  start=$(date +%s)
  failures=""
  if ! "${orfs[@]}" finish > "$work/pnr.log" 2>&1; then
    failures=" flow (see $work/pnr.log)"
  fi
  stage=$(stage_reached "$results")
  {
    echo "stage $stage"
    echo "runtime_s $((${earlier_s:-0} + $(date +%s) - start))"
  } >> "$work/status.txt"

  # figures of the last stage reached, so that a failed run still has some
  if [ "$stage" != none ] && [ "$stage" != 1_synth ]; then
    if ! LDS_STAGE=$stage LDS_REPORT=$summary LDS_PATHS=$work/final_path.rpt \
      "${orfs[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=lds_final \
      >> "$work/pnr.log" 2>&1; then
      failures="$failures timing_report"
    fi
  fi
  if [ ! -f "$summary" ]; then
    echo "stage $stage" > "$summary"
  fi

  # the router's report lists each violation, and its log gives the count after every pass
  drc_report=$work/reports/asap7/$run/base/5_route_drc.rpt
  route_log=$work/logs/asap7/$run/base/5_2_route.log
  if [ -f "$drc_report" ]; then
    violations=$(grep -c "violation type" "$drc_report")
  elif [ -f "$route_log" ]; then
    violations=$(awk '/Number of violations =/ { count = $NF } END { sub(/\.$/, "", count); print count }' \
      "$route_log")
  else
    violations=""
  fi
  echo "route_drc_violations ${violations:-missing}" >> "$summary"

  check() {
    local value
    value=$(field "$summary" "$1")
    if [ -z "$value" ] || awk -v v="$value" 'BEGIN { exit !(v !~ /^-?[0-9.]+$/) }'; then
      failures="$failures $1 ${value:-missing}"
    elif [ "$2" = nonnegative ] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
      failures="$failures $1 $value"
    elif [ "$2" = zero ] && [ "$value" != 0 ]; then
      failures="$failures $1 $value"
    elif [ "$2" = one ] && [ "$value" != 1 ]; then
      failures="$failures $1 $value"
    fi
  }
  if [ "$stage" = 6_final ]; then
    for corner in WC BC; do
      check "setup_slack_ps_$corner" nonnegative
      check "hold_slack_ps_$corner" nonnegative
    done
    check unrouted_nets zero
    check route_drc_violations zero
    check power_grid_VDD one
    check power_grid_VSS one
    check earliest_flop_ps_WC nonnegative
    check earliest_flop_ps_BC nonnegative
  fi

  # routed netlist from unknown state through reset in icarus
  gate_list=dv/gate/${module}_gate_tb.f
  gate_netlist=$results/6_final.v
  if [ ! -f "$gate_list" ]; then
    echo "gate_reset no_testbench" >> "$summary"
    failures="$failures gate_reset (no $gate_list)"
  elif [ ! -f "$gate_netlist" ]; then
    echo "gate_reset no_netlist" >> "$summary"
    failures="$failures gate_reset (no routed netlist)"
  else
    # a port of the wrong width would prune or pad the checked outputs, so its warning fails
    cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
    if iverilog -g2012 -o "$work/gate.vvp" -c "$gate_list" "$gate_netlist" "${child_netlists[@]}" \
      "$cells_dir"/asap7sc7p5t_*_RVT_*.v "$cells_dir/empty.v" > "$work/gate.log" 2>&1 &&
      vvp -n "$work/gate.vvp" >> "$work/gate.log" 2>&1 &&
      grep -q "^PASS" "$work/gate.log" && ! grep -q "^FAIL" "$work/gate.log" &&
      ! grep -q "warning: Port .* expects" "$work/gate.log"; then
      echo "gate_reset pass" >> "$summary"
    else
      echo "gate_reset fail" >> "$summary"
      failures="$failures gate_reset (see $work/gate.log)"
    fi
  fi

  # timing models at both corners and the abstract view for the parent
  if [ -z "$failures" ] && [ "$macro" = 1 ]; then
    "${orfs[@]}" do-generate_abstract >> "$work/pnr.log" 2>&1
    for file in "$module.lef" "${module}_WC.lib" "${module}_BC.lib"; do
      if [ ! -s "$results/$file" ]; then
        failures="$failures abstract (no $file)"
      fi
    done
  fi

  if [ -n "$failures" ]; then
    echo "result FAIL" >> "$work/status.txt"
    echo "FAIL pnr/$run at $stage ($(echo "$failures" | sed 's/^ //'))"
    status=1
  else
    echo "result PASS" >> "$work/status.txt"
    echo "PASS pnr/$run"
  fi
done

report=$build/table_$(echo "$runs" | xargs | tr ' ' '_').md
scripts/pnr_table.sh "$build" $runs > "$report"
echo "table in $report"
exit $status
}

#!/usr/bin/env bash
# synthesized netlists of the named runs in place of their RTL inside lds_top, one top_lanes8 case
set -u
cd "$(dirname "$0")/.."
root=$PWD
case ${BUILD:-build} in
  /*) build=$BUILD ;;
  *) build=$root/${BUILD:-build} ;;
esac
syn=$build/syn
runs=${GATE_RUNS:-"regs mon fsync foe xpose_in pll lane_pll bps lane_bps slip xpose_out skew demap"}
stage=${GATE_STAGE:-synth}
vector_case=${GATE_CASE:-top_tail_flush_16qam}
seeds=${GATE_SEEDS:-"1 2"}
name=${GATE_NAME:-$stage-$(echo "$runs" | tr -s ' ' '_')}
work=$build/gate/$name
libraries=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

export TMPDIR=/tmp
mkdir -p "$work"

fail() {
  echo "FAIL gate/$name ($1)"
  exit 1
}

[ -d "${FLOW_HOME:-}/platforms/asap7" ] || fail "FLOW_HOME does not point to OpenROAD-flow-scripts"

# the RVT cells as Liberty functions, the macros and lane abstracts as black boxes
liberty="read_liberty -ignore_miss_func"
for group in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
  SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz; do
  liberty="$liberty $libraries/asap7sc7p5t_$group"
done
boxes="read_liberty -lib $libraries/fakeram*.lib $libraries/fakeregfile*.lib"

# netlists
swapped=""
netlists=()
{
  echo "commit $(git rev-parse --short HEAD)"
  echo "stage $stage"
  echo "case $vector_case"
} > "$work/report.txt"
for run in $runs; do
  base=$syn/$run/results/asap7/$run/base
  case $stage in
    synth) source_netlist=$base/1_2_yosys.v ;;
    floorplan) source_netlist=$work/$run.floorplan.v ;;
    *) fail "unknown GATE_STAGE $stage" ;;
  esac
  if [ "$stage" = floorplan ]; then
    [ -s "$base/2_1_floorplan.odb" ] || fail "no $base/2_1_floorplan.odb"
    echo "read_db $base/2_1_floorplan.odb; write_verilog $source_netlist" > "$work/$run.export.tcl"
    openroad -exit -no_splash "$work/$run.export.tcl" > "$work/$run.export.log" 2>&1 ||
      fail "netlist export of $run, see $work/$run.export.log"
  fi
  [ -s "$source_netlist" ] || fail "no netlist $source_netlist"

  module=$(awk '/^module /{ sub(/\(.*/, "", $2); print $2; exit }' "$source_netlist")
  [ -n "$(find rtl -name "$module.sv")" ] || fail "no RTL file of $module"

  # commit of the newest synth report that lists the run
  synth_report=$(ls -t $(grep -l "^$run " "$syn"/report_*.txt 2> /dev/null) 2> /dev/null | head -1)
  commit=unknown
  [ -n "$synth_report" ] && commit=$(awk '$1 == "commit" { print $2 }' "$synth_report")
  grep -q "differ" "$synth_report" 2> /dev/null && commit="$commit (rtl or syn modified)"
  echo "netlist $run $module commit $commit" >> "$work/report.txt"

  abstracts=""
  for lib in "$syn/$run"/abstract/*.lib; do
    [ -e "$lib" ] && abstracts="$abstracts $lib"
  done
  [ -n "$abstracts" ] && abstracts="read_liberty -lib $abstracts"

  flat=$work/$run.flat.v
  if ! /usr/bin/time -f "%e s %M kB" -o "$work/$run.flatten.time" yosys -q -l "$work/$run.flatten.log" -p "
    $liberty
    $boxes
    $abstracts
    read_verilog $source_netlist
    hierarchy -top $module
    flatten
    hierarchy -top $module
    opt_clean -purge
    select -assert-none t:*_ASAP7_75t_*
    write_verilog -noattr $flat" > /dev/null 2>&1; then
    fail "flattening $run, see $work/$run.flatten.log"
  fi
  swapped="$swapped $module"
  netlists+=("$flat")
done

# file list: the RTL top less every swapped unit, the macro models and the netlists
expand() {
  local word
  while read -r word rest; do
    case $word in
      -f) expand < "$rest" ;;
      '') ;;
      *) echo "$word" ;;
    esac
  done
}
{
  echo "+define+LDS_LANES=8"
  expand < rtl/lds.f | while read -r file; do
    keep=1
    for module in $swapped; do
      [ "$(basename "$file" .sv)" = "$module" ] && keep=0
    done
    [ $keep -eq 1 ] && echo "$file"
  done
  echo dv/gate/top/lds_gate_macros.sv
  echo "$work/macros.sv"
  printf '%s\n' "${netlists[@]}"
  echo dv/tb/tb_top.sv
  # the tail checkers probe nets inside the transposers
  case " $swapped " in
    *" lds_xpose_in "* | *" lds_xpose_out "*) ;;
    *) echo dv/sva/lds_tail_chk.sv ;;
  esac
} > "$work/files.f"

# one named model per macro that the RAM wrappers instantiate, sized from its name
grep -ho 'fake[a-z0-9]*_[0-9]*x[0-9]*' rtl/lib/lds_ram_sp.sv rtl/lib/lds_ram_1r1w.sv | sort -u |
  while read -r macro; do
    size=${macro##*_}
    words=${size%x*}
    width=${size#*x}
    address="[\$clog2($words)-1:0]"
    data="[$width-1:0]"
    case $macro in
      fakeregfile_*)
        echo "module $macro (input logic wclk, rclk, wen_in, ren_in, input logic $address waddr_in, raddr_in,"
        echo "    input logic $data wdata_in, wmask_in, output logic $data rdata_out);"
        echo "  lds_gate_ram_1r1w #(.WORDS($words), .WIDTH($width)) u_model (.*);"
        ;;
      *)
        echo "module $macro (input logic clk, ce_in, we_in, input logic $address addr_in,"
        echo "    input logic $data wd_in, output logic $data rd_out);"
        echo "  lds_gate_ram_sp #(.WORDS($words), .WIDTH($width)) u_model (.*);"
        ;;
    esac
    echo "endmodule"
  done > "$work/macros.sv"
[ -s "$work/macros.sv" ] || fail "no macro found in rtl/lib"

# vectors while the model builds
vectors=$work/vec
rm -rf "$vectors"
python3 dv/model/make_vectors.py "$vector_case" "$vectors/$vector_case" --lanes 8 > "$work/gen.log" 2>&1 &
gen_pid=$!

# Every netlist is compiled once however many instances it has. Inlined, the 16 instances of
# the PLL lane took 4.6 GB in verilation before it was stopped, and as hierarchical blocks
# every child run parses every netlist again.
{
  echo '`verilator_config'
  for module in $swapped; do
    echo "no_inline -module \"$module\""
  done
} > "$work/blocks.vlt"

rm -rf "$work/obj"
if ! /usr/bin/time -f "%e s %M kB" -o "$work/verilate.time" verilator --cc --exe --main --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --top-module tb "$work/blocks.vlt" \
  --verilate-jobs 2 -Mdir "$work/obj" -o sim -f "$work/files.f" > "$work/build.log" 2>&1; then
  fail "verilation, see $work/build.log"
fi
if ! /usr/bin/time -f "%e s %M kB" -o "$work/compile.time" make -C "$work/obj" -f Vtb.mk -j 2 \
  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> "$work/build.log" 2>&1; then
  fail "C++ compile, see $work/build.log"
fi
wait $gen_pid || fail "vector generation, see $work/gen.log"

# every seed starts the flops and RAMs from its own random state
status=0
for seed in $seeds; do
  log=$work/seed$seed.log
  /usr/bin/time -f "%e s %M kB" -o "$work/seed$seed.time" "$work/obj/sim" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +vec="$vectors" +case="$vector_case" ${GATE_PLUSARGS:-} > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -e '%Error' -e '%Fatal' -e '^FAIL' "$log"; then
    echo "PASS gate/$name/seed$seed"
  else
    echo "FAIL gate/$name/seed$seed (rc $rc, see $log)"
    status=1
  fi
done

for step in "$work"/*.time; do
  echo "time $(basename "$step" .time) $(cat "$step" | tail -1)" >> "$work/report.txt"
done
exit $status

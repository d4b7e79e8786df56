#!/usr/bin/env bash
# elaborate the layout build in yosys and fail on latches, loops, undriven or multiply driven nets
set -u
cd "$(dirname "$0")/.." || exit 2
build=${BUILD:-build}/elab
mkdir -p "$build"
export TMPDIR=/tmp
# shellcheck source=common.sh
source scripts/common.sh
jobserver_init 1
trap jobserver_done EXIT
log="$build/elab.log"
rm -f "$build/times.tsv"
slot_take
timed "$build/times.tsv" elab/yosys_l8 yosys -q -l "$log" -p "
  read_slang -f rtl/lds_l8.f --top lds_top
  hierarchy -check -top lds_top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" > /dev/null 2>&1
rc=$?
slot_give
if [ $rc -eq 0 ] && ! grep -qi -e 'latch inferred' -e 'logic loop' "$log"; then
  echo "PASS elab/yosys_l8"
else
  echo "FAIL elab/yosys_l8 (see $log)"
  exit 1
fi

#!/usr/bin/env bash
# lint every shipped build with verilator and slang; prints one PASS or FAIL line per check
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=${BUILD:-build}/lint
mkdir -p "$build"
# shellcheck source=common.sh
source scripts/common.sh
jobserver_init "${JOBS:-2}"
trap jobserver_done EXIT

check() {
  local name=$1
  shift
  slot_take
  timed "$build/times.tsv" "lint/$name" "$@" > "$build/$name.log" 2>&1
  local rc=$?
  slot_give
  if [ $rc -eq 0 ]; then
    echo "PASS lint/$name"
  else
    echo "FAIL lint/$name (see $build/$name.log)"
    return 1
  fi
}

rm -f "$build/times.tsv"
pids=()
for list in rtl/lds.f rtl/lds_l8.f; do
  name=$(basename "$list" .f)
  check "verilator_$name" verilator --lint-only -Wall --top-module lds_top scripts/lint/waivers.vlt -f "$list" &
  pids+=($!)
  check "slang_$name" slang --top lds_top -f "$list" &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status

#!/usr/bin/env bash
# lint every shipped build with verilator and slang; prints one PASS or FAIL line per check
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}/lint
mkdir -p "$build"
status=0
for list in rtl/lds.f rtl/lds_l8.f; do
  name=$(basename "$list" .f)
  if verilator --lint-only -Wall --top-module lds_top scripts/lint/waivers.vlt -f "$list" > "$build/verilator_$name.log" 2>&1; then
    echo "PASS lint/verilator_$name"
  else
    echo "FAIL lint/verilator_$name (see $build/verilator_$name.log)"
    status=1
  fi
  if slang --top lds_top -f "$list" > "$build/slang_$name.log" 2>&1; then
    echo "PASS lint/slang_$name"
  else
    echo "FAIL lint/slang_$name (see $build/slang_$name.log)"
    status=1
  fi
done
exit $status

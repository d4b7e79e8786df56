#!/usr/bin/env bash
# run test folders side by side; prints one PASS or FAIL line per case
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cores=$(nproc)
jobs=${TEST_JOBS:-$(( cores > 3 ? cores / 2 : 1 ))}
export VERILATOR_JOBS=${VERILATOR_JOBS:-2}
printf '%s\n' "$@" | xargs -P "$jobs" -I{} "$root/dv/run_test.sh" {} "${BUILD:-build}"

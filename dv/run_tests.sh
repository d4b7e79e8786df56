#!/usr/bin/env bash
# run test folders one after another; prints one PASS or FAIL line per case
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
status=0
for dir in "$@"; do
  "$root/dv/run_test.sh" "$dir" "${BUILD:-build}" || status=1
done
exit $status

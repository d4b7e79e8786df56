#!/usr/bin/env bash
# run test folders and close with the pass and fail count; known issues do not fail the run
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-build}
known="$root/dv/known_issues.txt"
results=$(mktemp)
for dir in "$@"; do
  "$root/dv/run_test.sh" "$dir" "$build" | tee -a "$results"
done
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
unexpected=0
while read -r _ id _; do
  if [ -f "$known" ] && grep -q "^${id%% *} " "$known"; then
    echo "known issue: $id"
  else
    unexpected=$((unexpected + 1))
  fi
done < <(grep '^FAIL' "$results")
rm -f "$results"
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]

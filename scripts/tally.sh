#!/usr/bin/env bash
# count PASS and FAIL lines from stdin; failures listed in dv/known_issues.txt do not fail the run
set -u
known="$(cd "$(dirname "$0")/.." && pwd)/dv/known_issues.txt"
passed=0
failed=0
unexpected=0
while IFS= read -r line; do
  echo "$line"
  case "$line" in
    PASS\ *) passed=$((passed + 1)) ;;
    FAIL\ *)
      failed=$((failed + 1))
      id=${line#FAIL }
      id=${id%% *}
      # the id is compared as plain text, because pytest ids carry brackets
      if [ -f "$known" ] && awk -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$known"; then
        echo "known issue: $id"
      else
        unexpected=$((unexpected + 1))
      fi
      ;;
  esac
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ] && [ $((passed + failed)) -gt 0 ]

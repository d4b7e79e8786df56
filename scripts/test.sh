#!/usr/bin/env bash
# model self-tests, unit tests and top-level tests; prints one PASS or FAIL line per case
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"
if ls dv/model/tests/test_*.py > /dev/null 2>&1; then
  python3 -m pytest -q -rA -p no:cacheprovider dv/model/tests > "$build/pytest.log" 2>&1
  rc=$?
  grep -E '^(PASSED|FAILED|ERROR) ' "$build/pytest.log" | sed -E 's/^PASSED /PASS pytest\//; s/^(FAILED|ERROR) /FAIL pytest\//'
  if [ $rc -ne 0 ] && ! grep -qE '^(FAILED|ERROR) ' "$build/pytest.log"; then
    echo "FAIL pytest/session (rc $rc, see $build/pytest.log)"
  fi
fi
tests=$(ls -d dv/unit/*/ dv/top/*/ 2> /dev/null)
[ -n "${TESTS:-}" ] && tests=$TESTS
# shellcheck disable=SC2086
dv/run_tests.sh $tests

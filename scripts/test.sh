#!/usr/bin/env bash
# model self-tests, unit tests and top-level tests; prints one PASS or FAIL line per case
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=${BUILD:-build}
mkdir -p "$build"
# shellcheck source=common.sh
source scripts/common.sh
cores=$(nproc)
jobserver_init "${JOBS:-$((${TEST_JOBS:-$((cores > 3 ? cores / 2 : 1))} * ${VERILATOR_JOBS:-2}))}"
trap jobserver_done EXIT

# model self-tests beside the folders, skipped when only some folders are named unless PYTEST=1
pytest_pid=
if { [ -z "${TESTS:-}" ] || [ "${PYTEST:-0}" = 1 ]; } && ls dv/model/tests/test_*.py > /dev/null 2>&1; then
  (
    slot_take
    timed "$build/pytest.times.tsv" pytest python3 -m pytest -q -rA -p no:cacheprovider dv/model/tests > "$build/pytest.log" 2>&1
    rc=$?
    slot_give
    grep -E '^(PASSED|FAILED|ERROR) ' "$build/pytest.log" | sed -E 's/^PASSED /PASS pytest\//; s/^(FAILED|ERROR) /FAIL pytest\//'
    if [ $rc -ne 0 ] && ! grep -qE '^(FAILED|ERROR) ' "$build/pytest.log"; then
      echo "FAIL pytest/session (rc $rc, see $build/pytest.log)"
    fi
    [ $rc -eq 0 ]
  ) &
  pytest_pid=$!
fi

tests=$(ls -d dv/unit/*/ dv/top/*/ 2> /dev/null)
[ -n "${TESTS:-}" ] && tests=$TESTS
# shellcheck disable=SC2086
dv/run_tests.sh $tests
status=$?
if [ -n "$pytest_pid" ]; then
  wait "$pytest_pid" || status=1
fi
exit $status

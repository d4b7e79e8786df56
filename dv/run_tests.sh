#!/usr/bin/env bash
# run test folders side by side; prints one PASS or FAIL line per case
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
cores=$(nproc)

# one pool of job slots for every build, compiler job and case
# TEST_JOBS folders of VERILATOR_JOBS compiler jobs each give the size of the pool.
# shellcheck source=../scripts/common.sh
source "$root/scripts/common.sh"
jobserver_init "${JOBS:-$((${TEST_JOBS:-$((cores > 3 ? cores / 2 : 1))} * ${VERILATOR_JOBS:-2}))}"
trap jobserver_done EXIT
export LDS_RUN_ID=${LDS_RUN_ID:-$$}

# product-size folders first, since they take longest
folders=()
for dir in "$@"; do
  dir=${dir%/}
  if grep -q '^-f rtl/lds.f' "$dir/tb.f" 2> /dev/null && ! grep -q '^+define+LDS_LANES=' "$dir/tb.f"; then
    folders=("$dir" "${folders[@]}")
  else
    folders+=("$dir")
  fi
done

status=0
pids=()
for dir in "${folders[@]}"; do
  if [ ! -f "$dir/tb.f" ]; then
    echo "FAIL $(basename "$dir") (no tb.f in $dir)"
    status=1
    continue
  fi
  "$root/dv/run_test.sh" "$dir" "${BUILD:-build}" &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status

#!/usr/bin/env bash
# build and run one test folder; prints one PASS or FAIL line per case
set -u
dir=${1%/}
build=${2:-build}/$(basename "$dir")
name=$(basename "$dir")
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
mkdir -p "$build"

if [ -f "$dir/gen.py" ]; then
  if ! python3 "$dir/gen.py" "$build/vec" > "$build/gen.log" 2>&1; then
    echo "FAIL $name (vector generation, see $build/gen.log)"
    exit 1
  fi
fi

# folders with the same file list share one build
extra=${VERILATOR_EXTRA:-}
key=$( (cat "$dir/tb.f"; echo "$extra") | md5sum | cut -c1-12)
obj=${2:-build}/obj_$key
if ! flock "$obj.lock" verilator --binary -j "${VERILATOR_JOBS:-$(nproc)}" --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module tb \
    -Mdir "$obj" -o sim $extra -f "$dir/tb.f" > "$build/build.log" 2>&1; then
  echo "FAIL $name (build, see $build/build.log)"
  exit 1
fi

status=0
cases="$dir/cases"
if [ -f "$cases" ]; then
  mapfile -t lines < <(grep -v '^\s*#' "$cases" | grep -v '^\s*$')
else
  lines=("default")
fi
for line in "${lines[@]}"; do
  read -r cname args <<< "$line"
  log="$build/$cname.log"
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-1200}" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+${SEED:-1} \
    +vec="$build/vec" $args > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -e '%Error' -e '%Fatal' -e '^FAIL' "$log"; then
    echo "PASS $name/$cname"
  else
    echo "FAIL $name/$cname (rc $rc, see $log)"
    status=1
  fi
done
exit $status

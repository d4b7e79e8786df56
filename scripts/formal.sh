#!/usr/bin/env bash
# run every SymbiYosys proof; an undecided or failing proof is a failure
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=${BUILD:-build}/formal
mkdir -p "$build"
export TMPDIR=/tmp
# shellcheck source=common.sh
source scripts/common.sh
jobserver_init "${JOBS:-2}"
trap jobserver_done EXIT

prove() {
  local sby_file=$1 name work rc
  name=$(basename "$(dirname "$sby_file")")/$(basename "$sby_file" .sby)
  work="$root/$build/${name//\//_}"
  rm -rf "$work"*
  slot_take
  (cd "$(dirname "$sby_file")" &&
    timed "$root/$build/times.tsv" "formal/$name" timeout "${FORMAL_TIMEOUT:-1200}" sby -f --prefix "$work" "$(basename "$sby_file")") > "$work.log" 2>&1
  rc=$?
  slot_give
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$work.log" &&
    ! grep -q -e 'DONE (FAIL' -e 'DONE (UNKNOWN' -e 'DONE (ERROR' -e 'DONE (TIMEOUT' "$work.log"; then
    echo "PASS formal/$name"
  else
    echo "FAIL formal/$name (see $work.log)"
    return 1
  fi
}

rm -f "$build/times.tsv"
status=0
pids=()
for sby_file in dv/formal/*/*.sby; do
  [ -f "$sby_file" ] || continue
  prove "$sby_file" &
  pids+=($!)
done
[ ${#pids[@]} -gt 0 ] || { echo "FAIL formal/none (no proofs found)"; status=1; }
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status

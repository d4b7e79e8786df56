#!/usr/bin/env bash
# run every SymbiYosys proof; an undecided or failing proof is a failure
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}/formal
mkdir -p "$build"
export TMPDIR=/tmp
status=0
found=0
for sby_file in dv/formal/*/*.sby; do
  [ -f "$sby_file" ] || continue
  found=1
  name=$(basename "$(dirname "$sby_file")")/$(basename "$sby_file" .sby)
  work="$PWD/$build/${name//\//_}"
  rm -rf "$work"*
  if (cd "$(dirname "$sby_file")" && timeout "${FORMAL_TIMEOUT:-1200}" sby -f --prefix "$work" "$(basename "$sby_file")") > "$work.log" 2>&1 \
    && grep -q 'DONE (PASS' "$work.log" && ! grep -q -e 'DONE (FAIL' -e 'DONE (UNKNOWN' -e 'DONE (ERROR' -e 'DONE (TIMEOUT' "$work.log"; then
    echo "PASS formal/$name"
  else
    echo "FAIL formal/$name (see $work.log)"
    status=1
  fi
done
[ $found -eq 1 ] || { echo "FAIL formal/none (no proofs found)"; status=1; }
exit $status

#!/usr/bin/env bash
# random recovery stress through the bit-accurate model; prints one PASS or FAIL line per draw
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=${BUILD:-build}
first=${FIRST:-10000}
count=${COUNT:-100}
jobs=${JOBS:-3}
status=0
# the draws are single-threaded, and idle BLAS threads only crowd a shared host
export OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1

for lanes in ${LANES:-8 128}; do
  # A LANES = 128 draw takes about ten times as long as one at LANES = 8.
  limit=${TIMEOUT:-$((lanes > 8 ? 3600 : 600))}
  out=$build/stress/lanes$lanes
  mkdir -p "$out"
  for ((seed = first; seed < first + count; seed++)); do
    rm -f "$out/$seed.jsonl" "$out/$seed.line" "$out/$seed.log"
  done

  # one process per draw, so that a crash or a time-out fails that draw alone
  seq "$first" $((first + count - 1)) | xargs -P "$jobs" -I{} bash -c '
    lanes=$1 seed=$2 out=$3 limit=$4
    timeout --kill-after=30 "$limit" python3 dv/model/recovery_stress.py --check --lanes "$lanes" \
      --first "$seed" --count 1 --out "$out/$seed.jsonl" > "$out/$seed.line" 2> "$out/$seed.log"
    rc=$?
    if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
      echo "FAIL stress$lanes/$seed timed out after $limit s" > "$out/$seed.line"
    elif ! grep -qE "^(PASS|FAIL) " "$out/$seed.line"; then
      echo "FAIL stress$lanes/$seed crashed (rc $rc, see $out/$seed.log)" > "$out/$seed.line"
    elif [ $rc -ne 0 ] && ! grep -q "^FAIL " "$out/$seed.line"; then
      echo "FAIL stress$lanes/$seed exit code $rc after a passing draw" > "$out/$seed.line"
    fi
    cat "$out/$seed.line" >> "$out/progress.log"
  ' stress "$lanes" {} "$out" "$limit"

  for ((seed = first; seed < first + count; seed++)); do
    if [ -s "$out/$seed.line" ]; then
      cat "$out/$seed.line"
    else
      echo "FAIL stress$lanes/$seed did not run"
    fi
    grep -q "^PASS " "$out/$seed.line" 2> /dev/null || status=1
  done

  # totals per cause and event beside the verdicts
  files=()
  for ((seed = first; seed < first + count; seed++)); do
    [ -s "$out/$seed.jsonl" ] && files+=("$out/$seed.jsonl")
  done
  if [ ${#files[@]} -gt 0 ]; then
    python3 dv/model/recovery_stress.py --summary "${files[@]}" > "$out/summary_${first}_$count.txt" 2>&1
    echo "totals of LANES = $lanes in $out/summary_${first}_$count.txt" >&2
  fi
done
exit $status

#!/usr/bin/env bash
# apply each row of dv/mutants/table.tsv to a copy and run its test; prints one PASS or FAIL line per row
# usage: scripts/mutants/run.sh [id ...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/table.tsv
out=${BUILD:-build}
[[ $out == /* ]] || out=$root/$out
work=$out/mutants
limit=${MUTANT_TIMEOUT:-3600}
export TEST_TIMEOUT=${TEST_TIMEOUT:-300}

# rows share the job slots of the run, or a pool of their own
# shellcheck source=../common.sh
source "$root/scripts/common.sh"
jobserver_init "${JOBS:-$(nproc)}"
trap jobserver_done EXIT
rows_at_once=${MUTANT_ROWS:-$(nproc)}

# the simulations are short, so compile time is what counts
unset COVERAGE
export VERILATOR_EXTRA="-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"

if [ ! -f "$table" ]; then
  echo "FAIL mutant/table (no $table)"
  exit 1
fi
mkdir -p "$work/vec"
rm -f "$work"/results/*
mkdir -p "$work/results"

# every row starts from one snapshot, of the work tree or of the commit named by REV
source=$work/source
rm -rf "$source"
mkdir -p "$source"
if [ -n "${REV:-}" ]; then
  git archive "$REV" rtl dv | tar -x -C "$source" || exit 2
else
  cp -r rtl dv "$source/"
fi
mkdir -p "$source/scripts"
cp scripts/common.sh "$source/scripts/"

# rows to run, tests without vector generation first so that they overlap it
mapfile -t rows < <(grep -v -e '^#' -e '^id	' -e '^\s*$' "$table")
selected=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ <<< "$row"
  if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx "$id"; then
    selected+=("$row")
  fi
done
mapfile -t selected < <(for row in "${selected[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ test _ <<< "$row"
  [ -f "$source/$test/gen.py" ] && rank=1 || rank=0
  printf '%s\t%s\n' "$rank" "$row"
done | sort -s -t $'\t' -k1,1n | cut -f2-)

# vectors do not depend on the RTL and are made once per test, or taken from the test run when their
# inputs have not changed since
tests=$(for row in "${selected[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ test _ <<< "$row"
  echo "$test"
done | sort -u)
for test in $tests; do
  name=$(basename "$test")
  rm -rf "$work/vec/$name" "$work/vec/$name.done" "$work/vec/$name.failed"
  if [ ! -f "$source/$test/gen.py" ]; then
    mkdir -p "$work/vec/$name"
    touch "$work/vec/$name.done"
  elif [ -f "$out/$name/vec.key" ] && [ "$(cat "$out/$name/vec.key")" = "$(cd "$source" && vector_key "$test")" ]; then
    ln -s "$out/$name/vec" "$work/vec/$name"
    touch "$work/vec/$name.done"
  else
    (
      slot_take
      if (cd "$source" && python3 "$test/gen.py" "$work/vec/$name") > "$work/vec/$name.log" 2>&1; then
        touch "$work/vec/$name.done"
      else
        touch "$work/vec/$name.failed"
      fi
      slot_give
    ) &
  fi
done

apply() {
  python3 - "$@" << 'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
line = lines[number - 1] if number <= len(lines) else ""
if line.split("//", 1)[0].strip() != old:
    sys.exit(1)
lines[number - 1] = line.replace(old, new, 1)
with open(path, "w") as handle:
    handle.writelines(lines)
EOF
}

verdict() {
  local out=$1 rc=$2 line log killed=0 timeout=0 unclear=0 passed=0
  if [ "$rc" -eq 124 ] || grep -q '^FAIL [^ ]* (build' "$out"; then
    echo "not built"
    return
  fi
  while IFS= read -r line; do
    case "$line" in
      PASS\ *) passed=$((passed + 1)) ;;
      FAIL\ *)
        log=${line##*see }
        log=${log%)}
        if [[ $line == *"(rc 124,"* ]]; then
          timeout=1
        elif [ -f "$log" ] && grep -q -e '^FAIL' -e '%Error' -e '%Fatal' "$log"; then
          killed=1
        else
          unclear=1
        fi
        ;;
    esac
  done < "$out"
  if [ $killed -eq 1 ]; then
    echo "killed"
  elif [ $timeout -eq 1 ]; then
    echo "not built"
  elif [ $unclear -eq 1 ] || [ $passed -eq 0 ]; then
    echo "no verdict"
  else
    echo "survived"
  fi
}

run_row() {
  local id unit file line class operator test outcome note old new
  IFS=$'\t' read -r id unit file line class operator test outcome note old new <<< "$1"
  local dir=$work/$id name result
  name=$(basename "$test")
  result=$work/results/$id

  case "$note" in
    waived*)
      echo "waived mutant/$id"
      echo "$id	waived" > "$result"
      return
      ;;
  esac

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$source/rtl" "$source/dv" "$source/scripts" "$dir/"
  if ! apply "$dir/$file" "$line" "$old" "$new"; then
    echo "FAIL mutant/$id (old text not found on $file:$line)"
    echo "$id	line gone" > "$result"
    return
  fi

  while [ ! -f "$work/vec/$name.done" ] && [ ! -f "$work/vec/$name.failed" ]; do
    sleep 2
  done
  if [ -f "$work/vec/$name.failed" ]; then
    echo "FAIL mutant/$id (vector generation, see $work/vec/$name.log)"
    echo "$id	no vectors" > "$result"
    return
  fi
  rm -f "$dir/$test/gen.py"
  mkdir -p "$dir/build/$name"
  ln -s "$work/vec/$name" "$dir/build/$name/vec"

  local rc outcome
  timed "$work/times.tsv" "$id" timeout "$limit" "$dir/dv/run_test.sh" "$test" build > "$dir/test.out" 2>&1
  rc=$?
  outcome=$(cd "$dir" && verdict test.out "$rc")
  case "$outcome" in
    killed) echo "PASS mutant/$id" ;;
    survived) echo "FAIL mutant/$id" ;;
    "not built") echo "FAIL mutant/$id (not built)" ;;
    *) echo "FAIL mutant/$id (no check fired, see $dir/test.out)" ;;
  esac
  echo "$id	$outcome" > "$result"
}

# rows side by side, their builds and cases in the shared slots
rm -f "$work/times.tsv"
pids=()
for row in "${selected[@]}"; do
  while :; do
    live=()
    for pid in "${pids[@]}"; do
      kill -0 "$pid" 2> /dev/null && live+=("$pid")
    done
    pids=("${live[@]}")
    [ "${#pids[@]}" -lt "$rows_at_once" ] && break
    sleep 1
  done
  run_row "$row" &
  pids+=($!)
done
wait

status=0
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id _ <<< "$row"
  if [ ! -f "$work/results/$id" ]; then
    echo "FAIL mutant/$id (no result)"
    status=1
  fi
done
cat "$work"/results/* > "$work/results.tsv" 2> /dev/null
grep -qv -e '	killed$' -e '	waived$' "$work/results.tsv" && status=1
exit $status

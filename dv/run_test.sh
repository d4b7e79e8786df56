#!/usr/bin/env bash
# build and run one test folder; prints one PASS or FAIL line per case
set -u
dir=${1%/}
out=${2:-build}
name=$(basename "$dir")
build=$out/$name
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
mkdir -p "$build"
rm -f "$build/times.tsv" "$build/build.done" "$build"/*.status

# shellcheck source=../scripts/common.sh
source "$root/scripts/common.sh"
jobserver_init "${VERILATOR_JOBS:-2}"
trap jobserver_done EXIT

times=$build/times.tsv

# build flavour
product_default="--hierarchical scripts/hier_blocks.vlt --verilate-jobs 4"
reduced_default="-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
# With COVERAGE=1 every folder at reduced size carries line and cover-point counters, so that one run
# gives the test results and the coverage data. The product size carries the cover points only.
product=0
grep -q '^-f rtl/lds.f' "$dir/tb.f" && ! grep -q '^+define+LDS_LANES=' "$dir/tb.f" && product=1
extra=(${VERILATOR_EXTRA:-})
# The reduced sizes compile at -O0, which takes a third of the compile time and adds seconds to runs
# that are short anyway.
if [ $product -eq 1 ]; then
  extra+=(${PRODUCT_EXTRA-$product_default})
else
  extra+=(${REDUCED_EXTRA-$reduced_default})
fi
coverage=0
after=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=1
  [ $product -eq 0 ] && extra+=(--coverage-line)
  extra+=(--coverage-user)
  grep -q '^-f rtl/lds.f' "$dir/tb.f" && after=(dv/sva/lds_cover.sv)
fi

# -MAKEFLAGS pairs go to the make of the model, since the build is not run by verilator
flags=()
make_flags=()
for ((i = 0; i < ${#extra[@]}; i++)); do
  if [ "${extra[i]}" = -MAKEFLAGS ]; then
    make_flags+=("${extra[i + 1]}")
    i=$((i + 1))
  else
    flags+=("${extra[i]}")
  fi
done

# vectors, made while the model builds
rm -rf "$build/cov"
echo "$dir" > "$build/folder.txt"
echo "${LDS_RUN_ID:-}" > "$build/run.id"
gen_pid=
# CASES="a b" runs only those cases of the folder and asks its generator for their vectors alone
wanted=(${CASES:-})
if [ -f "$dir/gen.py" ]; then
  rm -rf "$build/vec" "$build/vec.key"
  (
    slot_take
    timed "$times" "$name gen" python3 "$dir/gen.py" "$build/vec" "${wanted[@]}" > "$build/gen.log" 2>&1
    rc=$?
    slot_give
    # vectors of a subset of cases are not kept for reuse
    [ $rc -eq 0 ] && [ ${#wanted[@]} -eq 0 ] && vector_key "$dir" > "$build/vec.key"
    exit $rc
  ) &
  gen_pid=$!
fi

# folders with the same file list and flags share one build, made once per run
key=$( (cat "$dir/tb.f"; echo "${flags[*]} ${make_flags[*]} ${after[*]}") | md5sum | cut -c1-12)
obj=$out/obj_$key
run_id=${LDS_RUN_ID:-$$}
compile() (
  exec {lock}> "$obj.lock"
  flock "$lock"
  if [ "$(cat "$obj.run" 2> /dev/null)" = "$run_id" ] && [ -x "$obj/sim" ]; then
    exit 0
  fi
  rm -f "$obj.run"

  # Verilation holds one slot even with --verilate-jobs, whose threads run only in short phases. A
  # step that gathers several slots one by one can wait behind every smaller job of the run.
  slot_take
  trap slot_give EXIT
  # shellcheck disable=SC2068
  timed "$times" "$name verilate" verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --top-module tb \
    -Mdir "$obj" -o sim ${flags[@]} -f "$dir/tb.f" ${after[@]} > "$build/build.log" 2>&1 || exit 1

  timed "$times" "$name compile" make -C "$obj" -f Vtb.mk "${make_flags[@]}" >> "$build/build.log" 2>&1 || exit 1
  echo "$run_id" > "$obj.run"
)

build_ok=1
compile || build_ok=0
touch "$build/build.done"
gen_ok=1
if [ -n "$gen_pid" ]; then
  wait "$gen_pid" || gen_ok=0
fi
if [ $gen_ok -eq 0 ]; then
  echo "FAIL $name (vector generation, see $build/gen.log)"
  exit 1
fi
if [ $build_ok -eq 0 ]; then
  echo "FAIL $name (build, see $build/build.log)"
  exit 1
fi

# cases side by side, one slot each
run_case() {
  local cname=$1 args=$2 log=$build/$1.log rc
  local extra=()
  [ $coverage -eq 1 ] && extra=(+verilator+coverage+file+"$build/cov/$cname.dat")
  slot_take
  # shellcheck disable=SC2086
  timed "$times" "$name/$cname" timeout "${TEST_TIMEOUT:-1200}" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+${SEED:-1} \
    "${extra[@]}" +vec="$build/vec" $args > "$log" 2>&1
  rc=$?
  slot_give

  # data of a failing case is kept apart and not merged
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -e '%Error' -e '%Fatal' -e '^FAIL' "$log"; then
    echo "PASS $name/$cname"
    echo 0 > "$build/$cname.status"
  else
    if [ -f "$build/cov/$cname.dat" ]; then
      mkdir -p "$build/cov/failed"
      mv "$build/cov/$cname.dat" "$build/cov/failed/"
    fi
    echo "FAIL $name/$cname (rc $rc, see $log)"
    echo 1 > "$build/$cname.status"
  fi
}

[ $coverage -eq 1 ] && mkdir -p "$build/cov"
if [ -f "$dir/cases" ]; then
  mapfile -t lines < <(grep -v '^\s*#' "$dir/cases" | grep -v '^\s*$')
else
  lines=("default")
fi
if [ ${#wanted[@]} -gt 0 ]; then
  chosen=()
  for line in "${lines[@]}"; do
    read -r cname _ <<< "$line"
    [[ " ${wanted[*]} " == *" $cname "* ]] && chosen+=("$line")
  done
  if [ ${#chosen[@]} -ne ${#wanted[@]} ]; then
    echo "FAIL $name (CASES names a case that $dir/cases does not hold)"
    exit 1
  fi
  lines=("${chosen[@]}")
fi
for line in "${lines[@]}"; do
  read -r cname args <<< "$line"
  run_case "$cname" "$args" &
done
wait

status=0
for line in "${lines[@]}"; do
  read -r cname _ <<< "$line"
  [ "$(cat "$build/$cname.status" 2> /dev/null)" = 0 ] || status=1
done
exit $status

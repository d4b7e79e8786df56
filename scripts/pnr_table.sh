#!/usr/bin/env bash
# usage: scripts/pnr_table.sh BUILD_DIR RUN...
# prints the layout table of the named runs from build/pnr/<run>/status.txt and final.txt
set -u
build=$1
shift

value() {
  local found=""
  if [ -f "$1" ]; then
    found=$(awk -v key="$2" '$1 == key { print $2 }' "$1" | tail -1)
  fi
  echo "${found:-FAIL}"
}

pair() {
  echo "$(value "$1" "$2") / $(value "$1" "$3")"
}

minutes() {
  local seconds
  seconds=$(value "$1" runtime_s)
  if [ "$seconds" = FAIL ]; then
    echo FAIL
  else
    echo $(((seconds + 30) / 60))
  fi
}

echo "| Run | Result | Stage reached | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Unrouted nets | Router violations | Gate reset | Wall time (min) |"
echo "|---|---|---|---|---|---|---|---|---|---|---|"
for run in "$@"; do
  status=$build/$run/status.txt
  final=$build/$run/final.txt
  stage=$(value "$status" stage)

  # routing figures exist only for a routed block
  unrouted=FAIL
  violations=FAIL
  if [ "$stage" = 6_final ]; then
    unrouted=$(value "$final" unrouted_nets)
    violations=$(value "$final" route_drc_violations)
  fi

  echo "| \`$run\` | $(value "$status" result) | $stage | $(value "$final" cells) |" \
    "$(value "$final" area_um2) | $(pair "$final" setup_slack_ps_WC setup_slack_ps_BC) |" \
    "$(pair "$final" hold_slack_ps_WC hold_slack_ps_BC) | $unrouted | $violations |" \
    "$(value "$final" gate_reset) | $(minutes "$status") |"
done

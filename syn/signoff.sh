#!/usr/bin/env bash
# Sign-off table of the laid-out units
set -uo pipefail

build=${BUILD:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
status=0

printf '%-14s %8s %6s %10s %9s %9s %9s %9s %5s %8s  %s\n' unit cells macros 'area um2' \
  'setup WC' 'hold WC' 'setup BC' 'hold BC' DRC unrouted result

for unit in "$@"; do
  reports=${FLOW_WORK:-$root/build/$build/flow_${unit#brl_}}/reports/asap7/brl_${build}_${unit#brl_}/base
  signoff=$reports/brl_signoff.rpt
  drc=$reports/5_route_drc.rpt

  # A missing report or figure fails the unit
  missing=""
  [ -s "$signoff" ] || missing="$missing brl_signoff.rpt"
  [ -f "$drc" ] || missing="$missing 5_route_drc.rpt"
  declare -A figure=()
  if [ -s "$signoff" ]; then
    while read -r name value; do
      figure[$name]=$value
    done <"$signoff"
  fi
  for name in cells macros area_um2 setup_WC_ps hold_WC_ps setup_BC_ps hold_BC_ps unrouted_nets; do
    [[ ${figure[$name]:-} =~ ^-?[0-9.]+$ ]] || missing="$missing $name"
  done
  violations=-
  [ -f "$drc" ] && violations=$(grep -c '^ *violation type' "$drc")

  if [ -n "$missing" ]; then
    printf '%-14s missing:%s\n' "$unit" "$missing"
    status=1
    unset figure
    continue
  fi

  result=pass
  for name in setup_WC_ps hold_WC_ps setup_BC_ps hold_BC_ps; do
    awk -v slack="${figure[$name]}" 'BEGIN { exit !(slack < 0) }' && result=FAIL
  done
  [ "$violations" -eq 0 ] && [ "${figure[unrouted_nets]}" -eq 0 ] || result=FAIL
  [ "$result" = pass ] || status=1

  printf '%-14s %8s %6s %10s %9s %9s %9s %9s %5s %8s  %s\n' "$unit" "${figure[cells]}" \
    "${figure[macros]}" "${figure[area_um2]}" "${figure[setup_WC_ps]}" "${figure[hold_WC_ps]}" \
    "${figure[setup_BC_ps]}" "${figure[hold_BC_ps]}" "$violations" "${figure[unrouted_nets]}" "$result"
  unset figure
done

exit $status

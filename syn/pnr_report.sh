#!/bin/bash
# Print the layout checks of each unit and fail on any miss or missing report
set -uo pipefail
work=$1
shift
failed=0
printf '%-10s %8s %6s %15s %6s %5s %8s %8s %8s %8s  %s\n' design cells macros die_um routed drc \
  setup_WC setup_BC hold_WC hold_BC result
for design in "$@"; do
  rpt=$work/$design/reports/asap7/$design/base/ntv_pnr.rpt
  if [ ! -s "$rpt" ]; then
    stage=$(ls "$work/$design/results/asap7/$design/base/" 2>/dev/null | grep -E '^[0-9].*\.odb$' | sort | tail -n 1)
    printf '%-10s no layout report, last database %s\n' "$design" "${stage:-none}"
    failed=$((failed + 1))
    continue
  fi
  field() { awk -v key="$1" '$1 == key { print $2; exit }' "$rpt"; }

  # Decide each check, and treat a value that is not a number as a miss
  result=pass
  reasons=
  miss() {
    result=fail
    reasons="$reasons $1"
  }
  number='^-?[0-9]+(\.[0-9]+)?$'
  [ "$(field stage)" = 5_route ] || miss "stage=$(field stage)"
  [ "$(field routed)" = 1 ] || miss routed
  [ "$(field unrouted_nets)" = 0 ] || miss unrouted
  [ "$(field drc)" = 0 ] || miss drc
  for check in setup_WC setup_BC hold_WC hold_BC; do
    slack=$(field "$check")
    if ! [[ $slack =~ $number ]]; then
      miss "$check"
    elif awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      miss "$check"
    fi
  done
  printf '%-10s %8s %6s %7s x %5s %6s %5s %8s %8s %8s %8s  %s%s\n' "$design" "$(field cells)" \
    "$(field macros)" "$(awk '$1 == "die_um" { print $2; exit }' "$rpt")" \
    "$(awk '$1 == "die_um" { print $3; exit }' "$rpt")" "$(field routed)" "$(field drc)" \
    "$(field setup_WC)" "$(field setup_BC)" "$(field hold_WC)" "$(field hold_BC)" "$result" "$reasons"
  [ "$result" = pass ] || failed=$((failed + 1))
done
if [ "$failed" -gt 0 ]; then
  echo "pnr: $failed of $# units miss a check or have no report"
  exit 1
fi
echo "pnr: $# of $# units routed with no violation and no negative slack at WC and BC"

#!/bin/bash
# Print one line of figures per design from the floorplan timing reports
set -uo pipefail
work=$1
shift
missing=0
printf '%-10s %9s %7s %11s %10s %10s %9s %10s %9s\n' design cells macros area_um2 setup_ps tns_ps hold_ps \
  rst_setup rst_hold
for design in "$@"; do
  rpt=$work/$design/reports/asap7/$design/base/ntv_timing.rpt
  if [ ! -s "$rpt" ]; then
    printf '%-10s no report at %s\n' "$design" "$rpt"
    missing=$((missing + 1))
    continue
  fi
  field() { awk -v key="$1" '$1 == key { print $2; exit }' "$rpt"; }
  printf '%-10s %9s %7s %11s %10s %10s %9s %10s %9s\n' "$design" "$(field cells)" "$(field macros)" \
    "$(field area_um2)" "$(field setup_wns_ps)" "$(field setup_tns_ps)" "$(field hold_wns_ps)" \
    "$(field reset_setup_WC)" "$(field reset_hold_BC)"
done
if [ "$missing" -gt 0 ]; then
  echo "synth: $missing designs have no report"
  exit 1
fi

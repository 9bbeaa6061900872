#!/bin/bash
# Print the headline figures of one floorplan timing report
set -euo pipefail
work=$1
design=$2
rpt=$work/reports/asap7/$design/base/ntv_timing.rpt
if [ ! -s "$rpt" ]; then
  echo "summary: $rpt missing"
  exit 1
fi
grep -E "^(design|stage|cells|macros|area_um2|reset_tree|setup_wns_ps|setup_tns_ps|hold_wns_ps|reset_endpoints|(reset_)?(setup|hold)_(WC|BC)) " "$rpt"
awk '/^Startpoint/ { print; getline; print; getline; print; n++ } n == 2 { exit }' "$rpt"
grep -m2 "slack" "$rpt"

#!/bin/bash
# OpenSTA or OpenROAD run with the flow's libraries of both corners
# Usage: syn/sta.sh <script.tcl> <log>, with the script's NTV_ variables set and NTV_TOOL
# set to openroad for a script that changes the netlist
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
script=$1
log=$2
flow=${FLOW_HOME:-/opt/orfs/flow}
test -d "$flow" || { echo "sta: FLOW_HOME $flow not found"; exit 1; }

# Ask the flow for the library lists of this configuration
flow_var() {
  make --no-print-directory -s -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    NTV_ROOT="$root" DESIGN_NAME=ntv_top NTV_SOURCES=rtl/ntv_pkg.f WORK_HOME=/tmp \
    "print-$1" | sed "s/^$1: //"
}

# Keep the macros apart, because they have one view for both corners
wc_libs=$(flow_var WC_LIB_FILES)
bc_libs=$(flow_var BC_LIB_FILES)
NTV_WC_LIBS=$(echo "$wc_libs" | tr ' ' '\n' | grep -v '/fake' | xargs)
NTV_BC_LIBS=$(echo "$bc_libs" | tr ' ' '\n' | grep -v '/fake' | xargs)
NTV_MACRO_LIBS=$(echo "$wc_libs" | tr ' ' '\n' | grep '/fake' | xargs)
test -n "$NTV_WC_LIBS" -a -n "$NTV_BC_LIBS" || { echo "sta: no libraries from the flow"; exit 1; }
export NTV_WC_LIBS NTV_BC_LIBS NTV_MACRO_LIBS
export NTV_SDC=${NTV_SDC:-$root/syn/constraint.sdc}

# Give OpenROAD the cell views and the cells the flow leaves out
tool=${NTV_TOOL:-sta}
if [ "$tool" = openroad ]; then
  NTV_LEFS="$(flow_var TECH_LEF) $(flow_var SC_LEF) $(flow_var ADDITIONAL_LEFS)"
  NTV_DONT_USE=$(flow_var DONT_USE_CELLS)
  export NTV_LEFS NTV_DONT_USE
fi

# Run and keep the peak memory, and fail on any tool error
/usr/bin/time -f "peak_kb %M seconds %e" -o "$log.time" "$tool" -no_init -exit "$script" >"$log" 2>&1 || {
  echo "sta: $script failed, see $log"
  exit 1
}
if grep -qE "^(Error|\[ERROR)" "$log"; then
  grep -E "^(Error|\[ERROR)" "$log" | head -n 5
  echo "sta: $script reported errors, see $log"
  exit 1
fi
cat "$log.time" >>"$log"

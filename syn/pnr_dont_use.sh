#!/bin/bash
# Cells that the layout must not use: the platform's list with the hold buffers taken out
# Usage: syn/pnr_dont_use.sh
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
test -d "$flow" || { echo "dont_use: FLOW_HOME $flow not found" >&2; exit 1; }

# Ask the flow for its patterns and the libraries of both corners
flow_var() {
  make --no-print-directory -s -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    NTV_ROOT="$root" DESIGN_NAME=ntv_top NTV_SOURCES=rtl/ntv_pkg.f WORK_HOME=/tmp \
    "print-$1" | sed "s/^$1: //"
}
patterns=$(flow_var DONT_USE_CELLS)
libs="$(flow_var WC_LIB_FILES) $(flow_var BC_LIB_FILES)"
test -n "$patterns" || { echo "dont_use: the flow gives no DONT_USE_CELLS" >&2; exit 1; }

# Expand the patterns over the cell names, because the flow takes patterns and cannot
# leave one cell of a pattern out
cells=$(for lib in $libs; do
  case "$lib" in
    *.gz) zcat "$lib" ;;
    *) cat "$lib" ;;
  esac
done | sed -n 's/^ *cell *( *"\{0,1\}\([A-Za-z0-9_]*\).*/\1/p' | sort -u)
test -n "$cells" || { echo "dont_use: no cells found in the libraries" >&2; exit 1; }
list=
for cell in $cells; do
  case "$cell" in
    HB*) continue ;;
  esac
  for pattern in $patterns; do
    # shellcheck disable=SC2254
    case "$cell" in
      $pattern)
        list="$list $cell"
        break
        ;;
    esac
  done
done
echo "${list# }"

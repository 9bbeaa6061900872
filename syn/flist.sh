#!/bin/bash
# Expand .f file lists into absolute source paths
set -euo pipefail
root=$1
shift

expand() {
  local list=$1
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case "$line" in
      '') ;;
      -f\ *) expand "$root/${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done <"$list"
}

for list in "$@"; do
  case "$list" in
    *.f) expand "$root/$list" ;;
    *) echo "$root/$list" ;;
  esac
done

#!/usr/bin/env bash
# =============================================================================
# files.sh : flat RTL file list for the flow
# =============================================================================
set -euo pipefail

root=$1

expand() {
  local list=$1
  while read -r line; do
    case "$line" in
      -f\ *) expand "$root/${line#-f }" ;;
      +incdir+*|'') ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}
expand "$root/rtl/hb_bisr.f"

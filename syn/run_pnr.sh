#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : layout of the large build and sign-off figures
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr
mkdir -p "$work"
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}

# ---------------------------------------------------------------- file list
"$root/syn/files.sh" "$root" > "$work/files.txt"

# ---------------------------------------------------------------- flow
flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    HB_ROOT="$root" HB_WORK="$work" NUM_CORES="$cores" "$@"
}
flow finish > "$work/flow.log" 2>&1 || { tail -40 "$work/flow.log"; exit 1; }

# ---------------------------------------------------------------- report
base=asap7/hb_bisr_large/base
libs_wc=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
libs_bc=$(flow -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
HB_LIBS_WC="$libs_wc" HB_LIBS_BC="$libs_bc" \
  HB_RESULTS="$work/results/$base" \
  openroad -no_init -no_splash -exit "$root/syn/pnr_report.tcl" \
  > "$work/signoff.log" 2>&1 || { tail -30 "$work/signoff.log"; exit 1; }
python3 "$root/syn/pnr_report.py" "$work/signoff.log" \
  "$work/logs/$base/5_2_route.log" | tee "$work/report.md"
exit "${PIPESTATUS[0]}"

#!/usr/bin/env bash
# =============================================================================
# run_tan_pnr.sh : layout of the network build and sign-off figures
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr_tan
design=hb_tan_synth
mkdir -p "$work"
export TMPDIR=/tmp

# The flow's own make must not inherit the flags of the make that called
# this script (an --eval or -n there breaks or empties the flow).
unset MAKEFLAGS MFLAGS MAKELEVEL
cores=${NUM_CORES:-4}

flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/tan_config.mk" WORK_HOME="$work" \
    HB_ROOT="$root" NUM_CORES="$cores" "$@"
}

# ---------------------------------------------------------------- flow
# Every run starts from synthesis, because the flow does not notice changes
# to the include files or to tan_config.mk.
flow clean_synth > /dev/null
flow finish > "$work/flow.log" 2>&1 || { tail -40 "$work/flow.log"; exit 1; }

# ---------------------------------------------------------------- report
# The controller's sign-off scripts hold nothing specific to its build.
base=asap7/$design/base
libs_wc=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
libs_bc=$(flow -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
HB_LIBS_WC="$libs_wc" HB_LIBS_BC="$libs_bc" \
  HB_RESULTS="$work/results/$base" \
  openroad -no_init -no_splash -exit "$root/syn/pnr_report.tcl" \
  > "$work/signoff.log" 2>&1 || { tail -30 "$work/signoff.log"; exit 1; }
python3 "$root/syn/pnr_report.py" "$work/signoff.log" \
  "$work/logs/$base/5_2_route.log" | tee "$work/report.md"
exit "${PIPESTATUS[0]}"

#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : synthesis, slow-corner timing and storage check
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/syn
mkdir -p "$work"
export TMPDIR=/tmp

# ---------------------------------------------------------------- file list
"$root/syn/files.sh" "$root" > "$work/files.txt"

# ---------------------------------------------------------------- synthesis
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" HB_ROOT="$root" HB_WORK="$work" \
  synth > "$work/synth.log" 2>&1 || { tail -30 "$work/synth.log"; exit 1; }

# ---------------------------------------------------------------- reports
netlist=$work/results/asap7/hb_bisr_large/base/1_2_yosys.v
libs=$(make -s -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" HB_ROOT="$root" HB_WORK="$work" \
  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
HB_LIBS="$libs" HB_NETLIST="$netlist" HB_ROOT="$root" \
  sta -no_init -exit "$root/syn/timing.tcl" > "$work/timing.log" 2>&1 || {
  tail -30 "$work/timing.log"; exit 1; }
python3 "$root/syn/report.py" "$netlist" "$work/timing.log" \
  "$work/results/asap7/hb_bisr_large/base/mem.json" | tee "$work/report.md"
exit "${PIPESTATUS[0]}"

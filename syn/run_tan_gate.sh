#!/usr/bin/env bash
# =============================================================================
# run_tan_gate.sh : gate-level checks of the network netlist
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/gate_tan
mkdir -p "$work"
export TMPDIR=/tmp
cd "$root"

netlist=$root/build/syn_tan/results/asap7/hb_tan_synth/base/1_2_yosys.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
passed=0
failed=0

verdict() {
  if [ "$1" -eq 0 ]; then
    echo "PASS $2"
    passed=$((passed + 1))
  else
    echo "FAIL $2 (log $3)"
    failed=$((failed + 1))
  fi
}

if [ ! -f "$netlist" ]; then
  echo "gate-tan: no netlist at $netlist, run make synth-tan first"
  echo "0 passed, 2 failed"
  exit 1
fi

# ---------------------------------------------------------------- reset from X
# Icarus keeps X in the cell models' flops, which Verilator cannot.
log=$work/reset.log
{
  iverilog -g2005 -o "$work/reset.vvp" -s tb_tan_gate_reset dv/gate/tb_tan_gate_reset.v \
    "$netlist" "$cells"/*RVT*.v "$cells/empty.v" &&
    vvp -n "$work/reset.vvp"
} > "$log" 2>&1
grep -q '^PASS gate_reset' "$log" && ! grep -q '^FAIL' "$log"
verdict $? "gate_reset (network netlist from X in Icarus)" "$log"

# ---------------------------------------------------------------- network test
# The network testbenches drive hb_tan_stress (four leaves, 8,192-bit box)
# and hb_tan_test (with controllers), whose ports and windows differ from
# hb_tan_synth, so no network test can run on this netlist.
echo "FAIL network test on the netlist (not run: no testbench takes hb_tan_synth)"
failed=$((failed + 1))

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

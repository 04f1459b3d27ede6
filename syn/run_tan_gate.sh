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
# The cell functions come from the Liberty files. Every root, hub and leaf
# module is kept so that the testbench can reach the link nets between them.
log=$work/net.log
libs=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -C "$root/build/syn_tan" \
  -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/tan_config.mk" \
  WORK_HOME="$root/build/syn_tan" HB_ROOT="$root" print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p')
script=""
for lib in $libs; do
  script="$script read_liberty -ignore_miss_func $lib;"
done
{
  [ -n "$libs" ] || echo "FAIL no slow-corner library from the flow"
  [ -n "$libs" ] && yosys -q -p "$script read_verilog $netlist; hierarchy -top hb_tan_synth; \
    setattr -mod -set keep_hierarchy 1 hb_tan_root* hb_tan_hub* hb_tan_leaf*; \
    flatten; opt_clean; write_verilog -noattr $work/netlist_cells.v" &&
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "${TB_JOBS:-2}" \
      -Idv/tan/tb -Idv/gate --top-module tb_tan_gate_net -Mdir "$work/tb_tan_gate_net" \
      "$work/netlist_cells.v" dv/tan/tb/hb_tan_tb_pkg.sv dv/gate/hb_tan_gate_pkg.sv \
      dv/tan/tb/hb_tan_host_if.sv dv/tan/tb/hb_tan_leaf_if.sv dv/tan/tb/hb_tan_fuse_box.sv \
      dv/gate/hb_tan_gate_slave.sv dv/gate/tb_tan_gate_net.sv &&
    "$work/tb_tan_gate_net/Vtb_tan_gate_net" +SEED=1 +verilator+seed+1 +verilator+rand+reset+2
} > "$log" 2>&1
grep -q '^PASS gate/tan_net' "$log" && ! grep -q '^FAIL' "$log"
verdict $? "network test on the netlist (Verilator)" "$log"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

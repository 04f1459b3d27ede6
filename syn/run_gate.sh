#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : gate-level checks of the synthesized large build
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/gate
mkdir -p "$work"
export TMPDIR=/tmp
cd "$root"

netlist=$root/build/syn/results/asap7/hb_bisr_large/base/1_2_yosys.v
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
  echo "gate: no netlist at $netlist, run make synth first"
  echo "0 passed, 2 failed"
  exit 1
fi

# ---------------------------------------------------------------- reset from X
# Icarus keeps X in the cell models' flops, which Verilator cannot.
log=$work/reset.log
{
  iverilog -g2005 -o "$work/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.v \
    "$netlist" "$cells"/*RVT*.v "$cells/empty.v" &&
    vvp -n "$work/reset.vvp"
} > "$log" 2>&1
grep -q '^PASS gate_reset' "$log" && ! grep -q '^FAIL' "$log"
verdict $? "gate_reset (netlist from X in Icarus)" "$log"

# ---------------------------------------------------------------- top-level test
# The cell functions come from the Liberty files, so Verilator sees plain
# gates and flops.
log=$work/program_later.log
libs=$(make -s -C "$root/build/syn" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$root/build/syn" \
  HB_ROOT="$root" HB_WORK="$root/build/syn" print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p')
script=""
for lib in $libs; do
  script="$script read_liberty -ignore_miss_func $lib;"
done
{
  yosys -q -p "$script read_verilog $netlist; hierarchy -top hb_bisr_large; \
    flatten; opt_clean; write_verilog -noattr $work/netlist_flat.v" &&
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "${TB_JOBS:-4}" \
      -Irtl/include -Idv/tb -Idv/tests -Idv/model --top-module tb_large \
      -Mdir "$work/tb_large" "$work/netlist_flat.v" dv/model/hb_ref_pkg.sv \
      dv/tb/hb_tb_if.sv dv/tb/hb_tb_pkg.sv dv/tests/hb_tests_pkg.sv \
      dv/tb/hb_sram_macro.sv dv/tb/hb_fuse_array.sv dv/tb/tb_large.sv &&
    "$work/tb_large/Vtb_large" +TEST=program_later +SEED=1 +verilator+seed+1 \
      +verilator+rand+reset+2
} > "$log" 2>&1
grep -q '^PASS large/program_later' "$log" && ! grep -q '^FAIL' "$log"
verdict $? "program_later on the netlist (Verilator)" "$log"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

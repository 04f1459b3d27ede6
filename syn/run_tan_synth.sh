#!/usr/bin/env bash
# =============================================================================
# run_tan_synth.sh : network synthesis, timing and cells per unit
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/syn_tan
design=hb_tan_synth
mkdir -p "$work"
export TMPDIR=/tmp

# The flow's own make must not inherit the flags of the make that called
# this script (an --eval or -n there breaks or empties the flow).
unset MAKEFLAGS MFLAGS MAKELEVEL

flow() {
  make -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/tan_config.mk" WORK_HOME="$work" HB_ROOT="$root" "$@"
}

# ---------------------------------------------------------------- synthesis
# Every run starts from synthesis, because the flow does not notice changes
# to the include files or to tan_config.mk.
flow clean_synth > /dev/null
flow synth > "$work/synth.log" 2>&1 || { tail -30 "$work/synth.log"; exit 1; }

# ---------------------------------------------------------------- timing
# Before placement the reset is one unbuffered net, so only data pins and
# outputs are timed, as in the controller's pre-placement report.
netlist=$work/results/asap7/$design/base/1_2_yosys.v
libs=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth-tan: FAIL no slow-corner library from the flow"; exit 1; }
cat > "$work/timing.tcl" <<TCL
foreach lib {$libs} {
  read_liberty \$lib
}
read_verilog $netlist
link_design $design
read_sdc $root/syn/tan.sdc

set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
set launch    [all_registers -clock_pins]
set capture   [all_registers -data_pins]

puts "tan-timing-begin"
report_checks -path_delay max -format full_clock_expanded -digits 1
report_wns -digits 1
report_tns -digits 1
puts "tan-timing-end"

foreach {group from to} [list register \$launch \$capture input \$inputs \$capture \\
                             output \$launch \$outputs through \$inputs \$outputs] {
  puts "tan-\$group-begin"
  report_checks -path_delay max -from \$from -to \$to -fields {input_pins} -digits 1
  puts "tan-\$group-end"
}
TCL
sta -no_init -exit "$work/timing.tcl" > "$work/timing.log" 2>&1 || {
  tail -30 "$work/timing.log"; exit 1; }

# ---------------------------------------------------------------- report
python3 "$root/syn/tan_report.py" "$netlist" "$work/timing.log" | tee "$work/report.md"
exit "${PIPESTATUS[0]}"

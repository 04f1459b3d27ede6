# =============================================================================
# pnr_report.tcl : routed figures of the large build at both corners
# =============================================================================

set results $::env(HB_RESULTS)
set corners {WC BC}

# ---------------------------------------------------------------- design
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(HB_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts one set of parasitics, so both corners share it.
foreach corner $corners {
  read_spef -corner $corner $results/6_final.spef
}

# ---------------------------------------------------------------- cells
set block [ord::get_db_block]
set logic 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}} {
    incr physical
  } else {
    incr logic
  }
}
puts "hb-cells $logic"
puts "hb-physical-cells $physical"

# ---------------------------------------------------------------- area
puts "hb-area-begin"
report_design_area
puts "hb-area-end"

# ---------------------------------------------------------------- routing
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "hb-unrouted $unrouted"

# ---------------------------------------------------------------- timing
# The scene queries return seconds, printed here in picoseconds.
foreach corner $corners {
  set scene [sta::find_scene $corner]
  puts "hb-corner $corner"
  foreach check {max min} name {setup hold} {
    set worst [expr {[sta::worst_slack_scene $scene $check] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $check] * 1e12}]
    puts "hb-$name-begin"
    puts [format "worst slack %.1f" $worst]
    puts [format "tns %.1f" $total]
    puts "hb-$name-end"
  }
  puts "hb-power-begin"
  report_power -scene $corner
  puts "hb-power-end"
}

puts "hb-paths-begin"
foreach corner $corners {
  report_checks -scenes $corner -path_delay max -digits 1
  report_checks -scenes $corner -path_delay min -digits 1
}
puts "hb-paths-end"

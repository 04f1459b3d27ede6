# =============================================================================
# timing.tcl : slow-corner setup timing after synthesis
# =============================================================================

foreach lib $::env(HB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HB_NETLIST)
link_design hb_bisr_large
read_sdc $::env(HB_ROOT)/syn/hb_bisr.sdc

# Before placement the reset is one unbuffered net, so only data pins are
# timed here, as the flow's own pre-placement reports do.
puts "hb-timing-begin"
report_checks -path_delay max -format full_clock_expanded -digits 1
report_wns -digits 1
report_tns -digits 1
puts "hb-timing-end"

puts "hb-register-begin"
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -digits 1
puts "hb-register-end"

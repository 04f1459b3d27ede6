// =============================================================================
// hb_tan_tb_pkg.sv : shared network testbench classes
// =============================================================================

// Constructor arguments take the names of the members they set, as usual in
// class code, so hidden names are expected here.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and virtual interfaces, which
// the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tan_tb_pkg;
  `include "hb_tan_rng.svh"
  `include "hb_tan_scoreboard.svh"
  `include "hb_tan_host_driver.svh"
  `include "hb_tan_fuse_box_model.svh"

  // The fuse box module registers its model here at time zero.
  hb_tan_fuse_box_model fuse_box;
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

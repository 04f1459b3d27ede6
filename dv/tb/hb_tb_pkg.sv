// =============================================================================
// hb_tb_pkg.sv : top-level testbench models, driver and environment
// =============================================================================

// Constructor arguments take the names of the members they set, as usual in
// class code, so hidden names are expected here.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and virtual interfaces, which
// the usage check does not follow, and the shared codes are included whole.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
// Checking code compares register fields with int model values, and the
// zero extension that brings them to one width is the intent.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tb_pkg;
  import hb_ref_pkg::*;

  `include "hb_defs.vh"
  `include "hb_rng.svh"
  `include "hb_build_cfg.svh"
  `include "hb_sram_model.svh"
  `include "hb_fuse_latency.svh"
  `include "hb_fuse_model.svh"

  // Macro and fuse models register here at time zero.
  hb_sram_model srams[16];
  hb_fuse_model fuse;

  `include "hb_apb_driver.svh"
  `include "hb_coverage.svh"

  // Created by the testbench top in the covergroup build only
  hb_coverage coverage;

  `include "hb_scoreboard.svh"
  `include "hb_env.svh"
endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */

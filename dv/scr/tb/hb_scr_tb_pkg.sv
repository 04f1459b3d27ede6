// =============================================================================
// hb_scr_tb_pkg.sv : scrub engine testbench models and environment
// =============================================================================

// Constructor arguments take the names of the members they set, as usual in
// class code, so hidden names are expected here.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and virtual interfaces, which
// the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
// Checking code compares register fields with int model values.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_scr_tb_pkg;
  import hb_scr_ref_pkg::*;

  `include "hb_rng.svh"
  `include "hb_sram_model.svh"

  // Macro models register here at time zero.
  hb_sram_model srams[16];

  `include "hb_scr_apb.svh"
  `include "hb_scr_scoreboard.svh"
  `include "hb_scr_agent.svh"
  `include "hb_scr_env.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

// =============================================================================
// hb_scr_sys_pkg.sv : system bench agents, environment and tests
// =============================================================================

// Constructor arguments take the names of the members they set.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and virtual interfaces, which
// the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// Register fields are compared with int model values.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_scr_sys_pkg;
  import hb_tb_pkg::*;
  import hb_scr_ref_pkg::*;

  `include "hb_scr_fn_agent.svh"
  `include "hb_scr_sys_env.svh"
  `include "hb_scr_sys_tests.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

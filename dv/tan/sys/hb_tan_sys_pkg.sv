// =============================================================================
// hb_tan_sys_pkg.sv : test build harness, environment and tests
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
package hb_tan_sys_pkg;
  import hb_tb_pkg::*;
  import hb_tan_tb_pkg::*;
  import hb_tan_ref_pkg::*;

  `include "hb_tan_unit.svh"
  `include "hb_tan_sys_env.svh"
  `include "hb_tan_sys_tests.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

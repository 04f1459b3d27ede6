// =============================================================================
// hb_tan_stress_pkg.sv : stress bench stand-ins and environment
// =============================================================================

/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tan_stress_pkg;
  import hb_tan_ref_pkg::*;
  import hb_tan_tb_pkg::*;

  `include "hb_tan_apb_slave_model.svh"

  // The slave modules register here at time zero.
  hb_tan_apb_slave_model slaves[4];

  `include "hb_tan_requester.svh"
  `include "hb_tan_stress_env.svh"
  `include "hb_tan_coverage.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

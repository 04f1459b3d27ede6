// =============================================================================
// hb_unit_pkg.sv : hb_fc and hb_ra unit testbench classes
// =============================================================================

// Constructor arguments take the names of the members they set.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and a virtual interface, which
// the usage check does not follow, and the shared codes are included whole.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// Model values are int and the ports are narrow vectors.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_unit_pkg;
  import hb_ref_pkg::*;

  `include "hb_defs.vh"

  // width of hb_unit_if.state_bits
  localparam int SLOT_STATE = 10 * (4 * 10 + 16);

  `include "hb_unit_case.svh"
  `include "hb_unit_bench.svh"
  `include "hb_unit_compare.svh"
  `include "hb_unit_rate.svh"
  `include "hb_unit_shared.svh"
  `include "hb_unit_env.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

// =============================================================================
// hb_tan_gate_pkg.sv : stand-ins for the network netlist test
// =============================================================================

/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tan_gate_pkg;
  import hb_tan_tb_pkg::*;

  `include "hb_tan_apb_slave_model.svh"
  `include "hb_tan_gate_requester.svh"

  // The slave modules register here at time zero.
  hb_tan_apb_slave_model slaves[16];
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

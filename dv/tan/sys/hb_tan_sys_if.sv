// =============================================================================
// hb_tan_sys_if.sv : controller resets of the test build
// =============================================================================

interface hb_tan_sys_if;
  logic [3:0] ctrl_rst_n;
endinterface

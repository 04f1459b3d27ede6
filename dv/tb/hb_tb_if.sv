// =============================================================================
// hb_tb_if.sv : testbench clock, reset, status and APB signals
// =============================================================================

// The testbench classes drive and sample these signals through a virtual
// interface, which the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_tb_if;
  logic        clk;
  logic        rst_n;
  logic        ready;
  logic        irq;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  longint      cycle;
  longint      released;

  initial cycle = 0;
  initial released = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // first cycle with rst_n high after the last reset
  always @(posedge clk) if (rst_n !== 1'b1) released <= cycle + 1;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
